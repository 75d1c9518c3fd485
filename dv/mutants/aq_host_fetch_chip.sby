[options]
mode prove
depth 8

[engines]
smtbmc yices

[script]
read_slang aq_pkg.sv aq_chip_wr_if.sv aq_job_if.sv aq_host_fetch.sv aq_host_fetch_chip_prove.sv --top aq_host_fetch_chip_prove
prep -top aq_host_fetch_chip_prove

[files]
../../rtl/pkg/aq_pkg.sv
../../rtl/if/aq_chip_wr_if.sv
../../rtl/if/aq_job_if.sv
../../rtl/host/aq_host_fetch.sv
aq_host_fetch_chip_prove.sv
