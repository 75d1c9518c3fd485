// Shared definitions and wrappers alone
rtl/pkg/aq_pkg.sv
rtl/if/aq_lane_if.sv
rtl/if/aq_xform_ctl_if.sv
rtl/common/aq_sync.sv
rtl/common/aq_ram_sp.sv
rtl/common/aq_ram_1r1w.sv
rtl/common/aq_fifo.sv
rtl/common/aq_async_fifo.sv
rtl/common/aq_mul.sv
