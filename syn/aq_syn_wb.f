// Wideband build for synthesis on ASAP7
-f rtl/aq_wb.f
rtl/common/aq_ram_sp_asap7.sv
rtl/common/aq_ram_1r1w_asap7.sv
+define+AQ_ASAP7
