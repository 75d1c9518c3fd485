// =============================================================================
// aq_detect_flat.sv  Flat-port shell of aq_detect for unit synthesis
// =============================================================================

// Yosys refuses interface ports on the top module, so a unit synthesized
// alone needs flat ports. This shell is not part of any build.

module aq_detect_flat
  import aq_pkg::*;
#(
    parameter  bit WIDEBAND  = 1'b0,
    parameter  int R5_DIGITS = R5_DIGITS_FULL,
    localparam int INDEX_W   = $clog2(points_of(n1_of(WIDEBAND), R5_DIGITS) / LANES)
) (
    input logic clk,
    input logic rst_n,

    // job control and context
    input  logic                         ctl_job_start,
    input  logic        [   RATIO_W-1:0] ctl_ratio,
    input  logic                         ctl_job_finish,
    input  logic                         ctl_context_valid,
    input  logic        [    CELL_W-1:0] ctl_doppler_cell,
    input  logic        [ACC_SLOT_W-1:0] ctl_acc_slot,
    input  logic                         ctl_first_block,
    input  logic                         ctl_last_block,
    output logic                         ctl_ready,
    output logic                         ctl_result_valid,
    output logic        [   POWER_W-1:0] ctl_peak_mant,
    output logic        [     POS_W-1:0] ctl_peak_index,
    output logic        [    CELL_W-1:0] ctl_peak_cell,
    output logic        [   POWER_W-1:0] ctl_second_mant,
    output logic        [     POS_W-1:0] ctl_second_index,
    output logic        [   POWER_W-1:0] ctl_floor_mant,
    output logic signed [     EXP_W-1:0] ctl_power_exp,
    output logic                         ctl_detected,
    output logic                         ctl_saturated,
    output logic                         ctl_zero_power,

    // transform monitor
    input logic signed [EXP_W-1:0] xf_out_exp,
    input logic                    xf_done,
    input logic                    xf_done_sat,

    // transform output beats
    input logic                           lane_valid,
    input logic [INDEX_W-1:0]             lane_index,
    input logic [  LANES-1:0][DATA_W-1:0] lane_re,
    input logic [  LANES-1:0][DATA_W-1:0] lane_im
);

  aq_detect_ctl_if ctl ();
  aq_xform_ctl_if xf ();
  aq_lane_if #(.INDEX_W(INDEX_W)) lane ();

  // ---------------------------------------------------------------------------
  // Control
  // ---------------------------------------------------------------------------
  assign ctl.job_start     = ctl_job_start;
  assign ctl.ratio         = ctl_ratio;
  assign ctl.job_finish    = ctl_job_finish;
  assign ctl.context_valid = ctl_context_valid;
  assign ctl.doppler_cell  = ctl_doppler_cell;
  assign ctl.acc_slot      = ctl_acc_slot;
  assign ctl.first_block   = ctl_first_block;
  assign ctl.last_block    = ctl_last_block;
  assign ctl_ready         = ctl.ready;
  assign ctl_result_valid  = ctl.result_valid;
  assign ctl_peak_mant     = ctl.peak_mant;
  assign ctl_peak_index    = ctl.peak_index;
  assign ctl_peak_cell     = ctl.peak_cell;
  assign ctl_second_mant   = ctl.second_mant;
  assign ctl_second_index  = ctl.second_index;
  assign ctl_floor_mant    = ctl.floor_mant;
  assign ctl_power_exp     = ctl.power_exp;
  assign ctl_detected      = ctl.detected;
  assign ctl_saturated     = ctl.saturated;
  assign ctl_zero_power    = ctl.zero_power;

  // ---------------------------------------------------------------------------
  // Transform
  // ---------------------------------------------------------------------------
  assign xf.out_exp        = xf_out_exp;
  assign xf.done           = xf_done;
  assign xf.done_sat       = xf_done_sat;

  // The detect unit watches only the end of a transform. The other fields are
  // tied off here because the shell has nothing to drive them from.
  logic unused_xf;
  assign xf.ready    = 1'b0;
  assign xf.start    = 1'b0;
  assign xf.in_shift = '0;
  assign xf.in_exp   = '0;
  assign unused_xf   = ^{xf.ready, xf.start, xf.in_shift, xf.in_exp};

  // ---------------------------------------------------------------------------
  // Lanes
  // ---------------------------------------------------------------------------
  assign lane.valid  = lane_valid;
  assign lane.index  = lane_index;
  assign lane.re     = lane_re;
  assign lane.im     = lane_im;

  aq_detect #(
      .WIDEBAND (WIDEBAND),
      .R5_DIGITS(R5_DIGITS)
  ) u_detect (
      .clk  (clk),
      .rst_n(rst_n),
      .ctl  (ctl),
      .xf   (xf),
      .lane (lane)
  );

endmodule
