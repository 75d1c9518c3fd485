// Checkers of the shared wrappers
rtl/common/aq_fifo_chk.sv
rtl/common/aq_async_fifo_chk.sv
rtl/common/aq_ram_sp_chk.sv
rtl/common/aq_ram_1r1w_chk.sv
