// Packages
rtl/pkg/aq_pkg.sv
rtl/transform/aq_xf_pass_pkg.sv

// Interfaces
rtl/if/aq_capture_ctl_if.sv
rtl/if/aq_chip_wr_if.sv
rtl/if/aq_detect_ctl_if.sv
rtl/if/aq_epoch_if.sv
rtl/if/aq_job_if.sv
rtl/if/aq_lane_if.sv
rtl/if/aq_record_if.sv
rtl/if/aq_replica_cmd_if.sv
rtl/if/aq_snap_rd_if.sv
rtl/if/aq_store_cmd_if.sv
rtl/if/aq_xform_ctl_if.sv

// Common wrappers
rtl/common/aq_sync.sv
rtl/common/aq_ram_sp.sv
rtl/common/aq_ram_1r1w.sv
rtl/common/aq_fifo.sv
rtl/common/aq_async_fifo.sv
rtl/common/aq_mul.sv

// Transform
rtl/transform/aq_xf_round.sv
rtl/transform/aq_xf_cmul.sv
rtl/transform/aq_xf_delay.sv
rtl/transform/aq_xf_kernel_pipe.sv
rtl/transform/aq_xf_twiddle_rom.sv
rtl/transform/aq_xf_wino5.sv
rtl/transform/aq_xf_wino8.sv
rtl/transform/aq_xf_r5.sv
rtl/transform/aq_xf_p8.sv
rtl/transform/aq_xf_p16.sv
rtl/transform/aq_xf_p2.sv
rtl/transform/aq_xf_max.sv
rtl/transform/aq_xf_locate.sv
rtl/transform/aq_xf_address.sv
rtl/transform/aq_xf_walk.sv
rtl/transform/aq_xf_bank_xbar.sv
rtl/transform/aq_xf_compute.sv
rtl/transform/aq_xf_sequencer.sv
rtl/transform/aq_transform.sv

// Replica
rtl/replica/aq_replica.sv
rtl/replica/aq_replica_carrier.sv
rtl/replica/aq_replica_code.sv
rtl/replica/aq_replica_fetch.sv
rtl/replica/aq_replica_sine.sv

// Capture
rtl/capture/aq_capture.sv
rtl/capture/aq_capture_packer.sv
rtl/capture/aq_capture_writer.sv

// Spectrum store
rtl/store/aq_spectrum_store.sv
rtl/store/aq_store_cmul.sv
rtl/store/aq_store_narrow.sv

// Detect
rtl/detect/aq_detect.sv
rtl/detect/aq_detect_cell_sum.sv
rtl/detect/aq_detect_lane.sv
rtl/detect/aq_detect_merge.sv
rtl/detect/aq_detect_result.sv
rtl/detect/aq_detect_rshift.sv
rtl/detect/aq_detect_scale.sv
rtl/detect/aq_detect_topk.sv

// Sequencer
rtl/sequencer/aq_seq_job.sv
rtl/sequencer/aq_seq_loop.sv
rtl/sequencer/aq_seq_slots.sv
rtl/sequencer/aq_sequencer.sv

// Host
rtl/host/aq_host.sv
rtl/host/aq_host_fetch.sv
rtl/host/aq_host_record.sv
rtl/host/aq_host_regs.sv

// Top level
rtl/top/aq_lane_mux.sv
rtl/top/aq_top.sv
