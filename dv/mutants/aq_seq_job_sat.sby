[options]
mode prove
depth 24

[engines]
smtbmc bitwuzla

[script]
read_slang aq_pkg.sv aq_seq_job.sv aq_seq_job_prove.sv aq_seq_job_sat_prove.sv --top aq_seq_job_prove -G CHECK_BOUND=0
prep -top aq_seq_job_prove

[files]
../../rtl/pkg/aq_pkg.sv
../../rtl/sequencer/aq_seq_job.sv
../formal/sequencer/aq_seq_job_prove.sv
aq_seq_job_sat_prove.sv
