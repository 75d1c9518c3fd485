-f rtl/aq_rtl.f
-f dv/aq_chk.f
dv/common/tb_aq_mul_case.sv
dv/common/tb_aq_mul.sv
