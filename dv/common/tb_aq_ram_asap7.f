rtl/common/aq_ram_sp.sv
rtl/common/aq_ram_1r1w.sv
rtl/common/aq_ram_sp_asap7.sv
rtl/common/aq_ram_1r1w_asap7.sv
syn/models/fakeram7_2048x39.sv
syn/models/fakeregfile_128x64.sv
dv/common/tb_aq_ram_asap7_case.sv
dv/common/tb_aq_ram_asap7.sv
