// Units with flat-port shells, for lint, elaboration and unit synthesis
-f rtl/aq_rtl.f
rtl/lint/aq_capture_flat.sv
rtl/lint/aq_replica_flat.sv
rtl/lint/aq_transform_flat.sv
rtl/lint/aq_spectrum_store_flat.sv
rtl/lint/aq_detect_flat.sv
rtl/lint/aq_sequencer_flat.sv
rtl/lint/aq_host_flat.sv
