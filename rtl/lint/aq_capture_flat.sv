// =============================================================================
// aq_capture_flat.sv  Flat-port shell of aq_capture for unit synthesis
// =============================================================================

// Yosys refuses interface ports on the top module, so a unit synthesized
// alone needs flat ports. The front-end ports keep their fe_ prefix, which
// puts them in the fe_clk domain of the constraints. This shell is not part
// of any build.

module aq_capture_flat
  import aq_pkg::*;
#(
    parameter bit WIDEBAND = 1'b0
) (
    input logic clk,
    input logic rst_n,
    input logic fe_clk,
    input logic fe_rst_n,

    // front-end samples
    input logic       fe_valid,
    input logic [7:0] fe_data,

    // capture control
    input  capture_mode_e                    ctl_mode,
    input  logic          [CAP_BLOCKS_W-1:0] ctl_one_shot_blocks,
    input  logic                             ctl_start,
    input  logic                             ctl_stop,
    output logic                             ctl_running,
    output logic                             ctl_start_ready,
    output logic                             ctl_epoch_valid,
    output logic          [     EPOCH_W-1:0] ctl_newest_epoch,
    output logic          [     EPOCH_W-1:0] ctl_oldest_epoch,
    output logic                             ctl_done_event,
    output logic                             ctl_overflow_event,
    output logic                             ctl_gap_event,
    output logic                             ctl_overrun_event,

    // epochs
    output logic               epoch_epoch_valid,
    output logic [EPOCH_W-1:0] epoch_newest_epoch,
    output logic [EPOCH_W-1:0] epoch_oldest_epoch,
    output logic [EPOCH_W-1:0] epoch_current_epoch,
    output logic               epoch_running,
    output logic               epoch_gap,
    input  logic               epoch_pin_valid,
    input  logic [EPOCH_W-1:0] epoch_pin_epoch,

    // snapshot reads
    input  logic                   snap_req,
    input  logic [SNAP_ADDR_W-1:0] snap_addr,
    output logic                   snap_gnt,
    output logic                   snap_rvalid,
    output logic [ AXI_DATA_W-1:0] snap_rdata
);

  aq_capture_ctl_if ctl ();
  aq_epoch_if epoch ();
  aq_snap_rd_if snap ();

  // ---------------------------------------------------------------------------
  // Control
  // ---------------------------------------------------------------------------
  assign ctl.mode            = ctl_mode;
  assign ctl.one_shot_blocks = ctl_one_shot_blocks;
  assign ctl.start           = ctl_start;
  assign ctl.stop            = ctl_stop;
  assign ctl_running         = ctl.running;
  assign ctl_start_ready     = ctl.start_ready;
  assign ctl_epoch_valid     = ctl.epoch_valid;
  assign ctl_newest_epoch    = ctl.newest_epoch;
  assign ctl_oldest_epoch    = ctl.oldest_epoch;
  assign ctl_done_event      = ctl.done_event;
  assign ctl_overflow_event  = ctl.overflow_event;
  assign ctl_gap_event       = ctl.gap_event;
  assign ctl_overrun_event   = ctl.overrun_event;

  // ---------------------------------------------------------------------------
  // Epochs
  // ---------------------------------------------------------------------------
  assign epoch_epoch_valid   = epoch.epoch_valid;
  assign epoch_newest_epoch  = epoch.newest_epoch;
  assign epoch_oldest_epoch  = epoch.oldest_epoch;
  assign epoch_current_epoch = epoch.current_epoch;
  assign epoch_running       = epoch.running;
  assign epoch_gap           = epoch.gap;
  assign epoch.pin_valid     = epoch_pin_valid;
  assign epoch.pin_epoch     = epoch_pin_epoch;

  // ---------------------------------------------------------------------------
  // Snapshot reads
  // ---------------------------------------------------------------------------
  assign snap.req            = snap_req;
  assign snap.addr           = snap_addr;
  assign snap_gnt            = snap.gnt;
  assign snap_rvalid         = snap.rvalid;
  assign snap_rdata          = snap.rdata;

  aq_capture #(
      .WIDEBAND(WIDEBAND)
  ) u_capture (
      .clk     (clk),
      .rst_n   (rst_n),
      .fe_clk  (fe_clk),
      .fe_rst_n(fe_rst_n),
      .fe_valid(fe_valid),
      .fe_data (fe_data),
      .ctl     (ctl),
      .epoch   (epoch),
      .snap    (snap)
  );

endmodule
