// Units with flat-port shells, for synthesis on ASAP7 before aq_top exists
-f rtl/lint/aq_units.f
rtl/common/aq_ram_sp_asap7.sv
rtl/common/aq_ram_1r1w_asap7.sv
+define+AQ_ASAP7
