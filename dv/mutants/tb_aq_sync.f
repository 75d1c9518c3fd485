rtl/common/aq_sync.sv
dv/mutants/tb_aq_sync.sv
