// ASAP7 RAM tiling with simulation models of the macros
rtl/common/aq_ram_sp_asap7.sv
rtl/common/aq_ram_1r1w_asap7.sv
syn/models/fakeram7_2048x39.sv
syn/models/fakeregfile_128x64.sv
