// =============================================================================
// aq_spectrum_store_flat.sv  Flat-port shell of aq_spectrum_store for synthesis
// =============================================================================

// Yosys refuses interface ports on the top module, so a unit synthesized
// alone needs flat ports. This shell is not part of any build.

module aq_spectrum_store_flat
  import aq_pkg::*;
#(
    parameter  bit WIDEBAND  = 1'b0,
    parameter  int R5_DIGITS = R5_DIGITS_FULL,
    localparam int INDEX_W   = $clog2(points_of(n1_of(WIDEBAND), R5_DIGITS) / LANES)
) (
    input logic clk,
    input logic rst_n,

    // commands
    input  logic                          cmd_arm,
    input  logic                          cmd_arm_code,
    input  logic        [     SLOT_W-1:0] cmd_arm_slot,
    input  logic                          cmd_read_start,
    input  logic        [     SLOT_W-1:0] cmd_read_slot,
    input  logic signed [BIN_SHIFT_W-1:0] cmd_read_shift,
    output logic                          cmd_ready,
    output logic signed [    SHIFT_W-1:0] cmd_src_shift,
    output logic signed [      EXP_W-1:0] cmd_src_exp,
    output logic                          cmd_read_sat,

    // transform monitor
    input logic signed [EXP_W-1:0] xf_out_exp,
    input logic                    xf_done,
    input logic                    xf_done_sat,

    // transform output beats
    input logic                           wr_valid,
    input logic [INDEX_W-1:0]             wr_index,
    input logic [  LANES-1:0][DATA_W-1:0] wr_re,
    input logic [  LANES-1:0][DATA_W-1:0] wr_im,

    // stored spectrum beats
    output logic                           rd_valid,
    output logic [INDEX_W-1:0]             rd_index,
    output logic [  LANES-1:0][DATA_W-1:0] rd_re,
    output logic [  LANES-1:0][DATA_W-1:0] rd_im
);

  aq_store_cmd_if cmd ();
  aq_xform_ctl_if xf ();
  aq_lane_if #(.INDEX_W(INDEX_W)) wr_lane ();
  aq_lane_if #(.INDEX_W(INDEX_W)) rd_lane ();

  // ---------------------------------------------------------------------------
  // Commands
  // ---------------------------------------------------------------------------
  assign cmd.arm        = cmd_arm;
  assign cmd.arm_code   = cmd_arm_code;
  assign cmd.arm_slot   = cmd_arm_slot;
  assign cmd.read_start = cmd_read_start;
  assign cmd.read_slot  = cmd_read_slot;
  assign cmd.read_shift = cmd_read_shift;
  assign cmd_ready      = cmd.ready;
  assign cmd_src_shift  = cmd.src_shift;
  assign cmd_src_exp    = cmd.src_exp;
  assign cmd_read_sat   = cmd.read_sat;

  // ---------------------------------------------------------------------------
  // Transform
  // ---------------------------------------------------------------------------
  assign xf.out_exp     = xf_out_exp;
  assign xf.done        = xf_done;
  assign xf.done_sat    = xf_done_sat;

  // The store monitors only the end of a transform. The other fields are
  // tied off here because the shell has nothing to drive them from.
  logic unused_xf;
  assign xf.ready      = 1'b0;
  assign xf.start      = 1'b0;
  assign xf.in_shift   = '0;
  assign xf.in_exp     = '0;
  assign unused_xf     = ^{xf.ready, xf.start, xf.in_shift, xf.in_exp};

  // ---------------------------------------------------------------------------
  // Lanes
  // ---------------------------------------------------------------------------
  assign wr_lane.valid = wr_valid;
  assign wr_lane.index = wr_index;
  assign wr_lane.re    = wr_re;
  assign wr_lane.im    = wr_im;
  assign rd_valid      = rd_lane.valid;
  assign rd_index      = rd_lane.index;
  assign rd_re         = rd_lane.re;
  assign rd_im         = rd_lane.im;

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
