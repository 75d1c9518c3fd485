-f rtl/aq_rtl.f
-f dv/aq_chk.f
dv/store/tb_aq_store_sat_case.sv
dv/store/tb_aq_store_sat.sv
