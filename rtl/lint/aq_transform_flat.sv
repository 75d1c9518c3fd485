// =============================================================================
// aq_transform_flat.sv  Flat-port shell of aq_transform for lint and elab
// =============================================================================

// Lint and elaboration need flat ports at the top, because a unit linted alone
// would leave its interface signals open and Yosys refuses interface ports on
// the top module. This shell is not part of any build. It puts the lane
// multiplexer of aq_top in front of the transform, as aq_top does, so that the
// transform's layout partition holds the multiplexer too.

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
    input  xform_kind_e                                                            source_kind,
    input  logic                                                                   replica_valid,
    input  logic        [$clog2(points_of(N1, R5_DIGITS) / LANES)-1:0]             replica_index,
    input  logic        [                                   LANES-1:0][DATA_W-1:0] replica_re,
    input  logic        [                                   LANES-1:0][DATA_W-1:0] replica_im,
    input  logic                                                                   store_valid,
    input  logic        [$clog2(points_of(N1, R5_DIGITS) / LANES)-1:0]             store_index,
    input  logic        [                                   LANES-1:0][DATA_W-1:0] store_re,
    input  logic        [                                   LANES-1:0][DATA_W-1:0] store_im,
    output logic                                                                   out_valid,
    output logic        [$clog2(points_of(N1, R5_DIGITS) / LANES)-1:0]             out_index,
    output logic        [                                   LANES-1:0][DATA_W-1:0] out_re,
    output logic        [                                   LANES-1:0][DATA_W-1:0] out_im
);

  localparam int INDEX_W = $clog2(points_of(N1, R5_DIGITS) / LANES);

  aq_xform_ctl_if ctl ();
  aq_lane_if #(.INDEX_W(INDEX_W)) replica_lane ();
  aq_lane_if #(.INDEX_W(INDEX_W)) store_lane ();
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
  assign replica_lane.valid = replica_valid;
  assign replica_lane.index = replica_index;
  assign replica_lane.re    = replica_re;
  assign replica_lane.im    = replica_im;
  assign store_lane.valid   = store_valid;
  assign store_lane.index   = store_index;
  assign store_lane.re      = store_re;
  assign store_lane.im      = store_im;
  assign out_valid     = out_lane.valid;
  assign out_index     = out_lane.index;
  assign out_re        = out_lane.re;
  assign out_im        = out_lane.im;

  aq_lane_mux u_lane_mux (
      .source_kind (source_kind),
      .replica_lane(replica_lane),
      .store_lane  (store_lane),
      .xform_lane  (in_lane)
  );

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
