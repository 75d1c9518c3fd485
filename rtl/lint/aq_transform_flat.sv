// =============================================================================
// aq_transform_flat.sv  Flat-port shell of aq_transform for lint and elab
// =============================================================================

// Lint and elaboration need flat ports at the top, because a unit linted alone
// would leave its interface signals open and Yosys refuses interface ports on
// the top module. This shell is not part of any build.

module aq_transform_flat
  import aq_pkg::*;
#(
    parameter int N1        = 8,
    parameter int R5_DIGITS = 4
) (
    input  logic                                                                   clk,
    input  logic                                                                   rst_n,
    output logic                                                                   ctl_ready,
    input  logic                                                                   ctl_start,
    input  logic signed [                                 SHIFT_W-1:0]             ctl_in_shift,
    input  logic signed [                                   EXP_W-1:0]             ctl_in_exp,
    output logic signed [                                   EXP_W-1:0]             ctl_out_exp,
    output logic                                                                   ctl_done,
    output logic                                                                   ctl_done_sat,
    input  logic                                                                   in_valid,
    input  logic        [$clog2(points_of(N1, R5_DIGITS) / LANES)-1:0]             in_index,
    input  logic        [                                   LANES-1:0][DATA_W-1:0] in_re,
    input  logic        [                                   LANES-1:0][DATA_W-1:0] in_im,
    output logic                                                                   out_valid,
    output logic        [$clog2(points_of(N1, R5_DIGITS) / LANES)-1:0]             out_index,
    output logic        [                                   LANES-1:0][DATA_W-1:0] out_re,
    output logic        [                                   LANES-1:0][DATA_W-1:0] out_im
);

  localparam int INDEX_W = $clog2(points_of(N1, R5_DIGITS) / LANES);

  aq_xform_ctl_if ctl ();
  aq_lane_if #(.INDEX_W(INDEX_W)) in_lane ();
  aq_lane_if #(.INDEX_W(INDEX_W)) out_lane ();

  // ---------------------------------------------------------------------------
  // Control
  // ---------------------------------------------------------------------------
  assign ctl.start     = ctl_start;
  assign ctl.in_shift  = ctl_in_shift;
  assign ctl.in_exp    = ctl_in_exp;
  assign ctl_ready     = ctl.ready;
  assign ctl_out_exp   = ctl.out_exp;
  assign ctl_done      = ctl.done;
  assign ctl_done_sat  = ctl.done_sat;

  // ---------------------------------------------------------------------------
  // Lanes
  // ---------------------------------------------------------------------------
  assign in_lane.valid = in_valid;
  assign in_lane.index = in_index;
  assign in_lane.re    = in_re;
  assign in_lane.im    = in_im;
  assign out_valid     = out_lane.valid;
  assign out_index     = out_lane.index;
  assign out_re        = out_lane.re;
  assign out_im        = out_lane.im;

  aq_transform #(
      .N1       (N1),
      .R5_DIGITS(R5_DIGITS)
  ) u_transform (
      .clk     (clk),
      .rst_n   (rst_n),
      .ctl     (ctl),
      .in_lane (in_lane),
      .out_lane(out_lane)
  );

endmodule
