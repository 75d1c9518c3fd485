// Units with flat-port shells, for lint and elaboration before aq_top exists
-f rtl/aq_rtl.f
rtl/lint/aq_transform_flat.sv
rtl/lint/aq_detect_flat.sv
