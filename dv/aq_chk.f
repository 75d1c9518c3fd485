// Bound checkers, simulation only
rtl/common/aq_fifo_chk.sv
rtl/common/aq_async_fifo_chk.sv
rtl/common/aq_ram_sp_chk.sv
rtl/common/aq_ram_1r1w_chk.sv
rtl/transform/aq_transform_chk.sv
rtl/transform/aq_xf_kernel_chk.sv
rtl/replica/aq_replica_chk.sv
rtl/replica/aq_replica_fetch_chk.sv
rtl/capture/aq_capture_chk.sv
rtl/store/aq_spectrum_store_chk.sv
rtl/detect/aq_detect_chk.sv
rtl/detect/aq_detect_merge_chk.sv
rtl/sequencer/aq_sequencer_chk.sv
rtl/host/aq_host_chk.sv
rtl/top/aq_top_chk.sv
