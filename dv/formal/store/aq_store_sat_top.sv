// =============================================================================
// aq_store_sat_top.sv  Proof harness of the spectrum store with free ports
// =============================================================================

module aq_store_sat_top
  import aq_pkg::*;
#(
    parameter bit WIDEBAND = 1'b0,
    parameter int R5_DIGITS = 2,
    localparam int POINTS = points_of(n1_of(WIDEBAND), R5_DIGITS),
    localparam int INDEX_W = $clog2(POINTS / LANES)
) (
    input logic                                      clk,
    input logic                                      arm,
    input logic                                      arm_code,
    input logic        [     SLOT_W-1:0]             arm_slot,
    input logic                                      read_start,
    input logic        [     SLOT_W-1:0]             read_slot,
    input logic signed [BIN_SHIFT_W-1:0]             read_shift,
    input logic signed [      EXP_W-1:0]             out_exp,
    input logic                                      done,
    input logic                                      done_sat,
    input logic                                      wr_valid,
    input logic        [    INDEX_W-1:0]             wr_index,
    input logic        [      LANES-1:0][DATA_W-1:0] wr_re,
    input logic        [      LANES-1:0][DATA_W-1:0] wr_im
);

  // ---------------------------------------------------------------------------
  // Reset
  // ---------------------------------------------------------------------------
  logic first = 1'b1;
  logic rst_n;

  always_ff @(posedge clk) first <= 1'b0;
  assign rst_n = !first;

  // ---------------------------------------------------------------------------
  // Store
  // ---------------------------------------------------------------------------
  aq_store_cmd_if cmd ();
  aq_xform_ctl_if xf ();
  aq_lane_if #(.INDEX_W(INDEX_W)) wr_lane ();
  aq_lane_if #(.INDEX_W(INDEX_W)) rd_lane ();

  assign cmd.arm        = arm;
  assign cmd.arm_code   = arm_code;
  assign cmd.arm_slot   = arm_slot;
  assign cmd.read_start = read_start;
  assign cmd.read_slot  = read_slot;
  assign cmd.read_shift = read_shift;
  assign xf.ready       = 1'b1;
  assign xf.start       = 1'b0;
  assign xf.in_shift    = '0;
  assign xf.in_exp      = '0;
  assign xf.out_exp     = out_exp;
  assign xf.done        = done;
  assign xf.done_sat    = done_sat;
  assign wr_lane.valid  = wr_valid;
  assign wr_lane.index  = wr_index;
  assign wr_lane.re     = wr_re;
  assign wr_lane.im     = wr_im;

  aq_spectrum_store #(
      .WIDEBAND (WIDEBAND),
      .R5_DIGITS(R5_DIGITS)
  ) u_store (
      .clk    (clk),
      .rst_n  (rst_n),
      .cmd    (cmd),
      .xf     (xf),
      .wr_lane(wr_lane),
      .rd_lane(rd_lane)
  );

endmodule
