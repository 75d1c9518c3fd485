[tasks]
prove
bound
reach

[options]
prove: mode prove
prove: depth 24
bound: mode prove
bound: depth 60
reach: mode cover
reach: depth 60

[engines]
# bitwuzla reaches depth 60 in two thirds of the time yices takes, but
# yices finds the cover traces faster.
prove: smtbmc bitwuzla
bound: smtbmc bitwuzla
reach: smtbmc yices

[script]
prove: read_slang aq_pkg.sv aq_seq_job.sv aq_seq_job_prove.sv --top aq_seq_job_prove -G CHECK_BOUND=0
bound: read_slang aq_pkg.sv aq_seq_job.sv aq_seq_job_prove.sv --top aq_seq_job_prove -G CHECK_BOUND=1
reach: read_slang aq_pkg.sv aq_seq_job.sv aq_seq_job_prove.sv --top aq_seq_job_prove -G CHECK_BOUND=0
prep -top aq_seq_job_prove

[files]
../../../rtl/pkg/aq_pkg.sv
../../../rtl/sequencer/aq_seq_job.sv
aq_seq_job_prove.sv
