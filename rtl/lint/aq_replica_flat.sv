// =============================================================================
// aq_replica_flat.sv  Flat-port shell of aq_replica for unit synthesis
// =============================================================================

// Yosys refuses interface ports on the top module, so a unit synthesized
// alone needs flat ports. This shell is not part of any build.

module aq_replica_flat
  import aq_pkg::*;
#(
    parameter  bit WIDEBAND = 1'b0,
    localparam int INDEX_W  = $clog2(points_of(n1_of(WIDEBAND), R5_DIGITS_FULL) / LANES)
) (
    input logic clk,
    input logic rst_n,

    // commands
    input  logic                      cmd_start,
    input  xform_kind_e               cmd_kind,
    input  logic        [EPOCH_W-1:0] cmd_epoch,
    input  logic                      cmd_offset,
    input  logic        [PHASE_W-1:0] cmd_centre_freq,
    input  logic                      cmd_chip_buffer,
    output logic                      cmd_ready,
    output logic signed [SHIFT_W-1:0] cmd_src_shift,
    output logic signed [  EXP_W-1:0] cmd_src_exp,

    // snapshot reads
    output logic                   snap_req,
    output logic [SNAP_ADDR_W-1:0] snap_addr,
    input  logic                   snap_gnt,
    input  logic                   snap_rvalid,
    input  logic [ AXI_DATA_W-1:0] snap_rdata,

    // code chip writes
    input logic                   chip_wr_valid,
    input logic                   chip_wr_buffer,
    input logic [CHIP_ADDR_W-1:0] chip_wr_addr,
    input logic [ AXI_DATA_W-1:0] chip_wr_data,

    // transform input beats
    output logic                           out_valid,
    output logic [INDEX_W-1:0]             out_index,
    output logic [  LANES-1:0][DATA_W-1:0] out_re,
    output logic [  LANES-1:0][DATA_W-1:0] out_im
);

  aq_replica_cmd_if cmd ();
  aq_snap_rd_if snap ();
  aq_chip_wr_if chip_wr ();
  aq_lane_if #(.INDEX_W(INDEX_W)) lane ();

  // ---------------------------------------------------------------------------
  // Commands
  // ---------------------------------------------------------------------------
  assign cmd.start       = cmd_start;
  assign cmd.kind        = cmd_kind;
  assign cmd.epoch       = cmd_epoch;
  assign cmd.offset      = cmd_offset;
  assign cmd.centre_freq = cmd_centre_freq;
  assign cmd.chip_buffer = cmd_chip_buffer;
  assign cmd_ready       = cmd.ready;
  assign cmd_src_shift   = cmd.src_shift;
  assign cmd_src_exp     = cmd.src_exp;

  // ---------------------------------------------------------------------------
  // Snapshot reads
  // ---------------------------------------------------------------------------
  assign snap_req        = snap.req;
  assign snap_addr       = snap.addr;
  assign snap.gnt        = snap_gnt;
  assign snap.rvalid     = snap_rvalid;
  assign snap.rdata      = snap_rdata;

  // ---------------------------------------------------------------------------
  // Code chips
  // ---------------------------------------------------------------------------
  assign chip_wr.valid   = chip_wr_valid;
  assign chip_wr.buffer  = chip_wr_buffer;
  assign chip_wr.addr    = chip_wr_addr;
  assign chip_wr.data    = chip_wr_data;

  // ---------------------------------------------------------------------------
  // Lanes
  // ---------------------------------------------------------------------------
  assign out_valid       = lane.valid;
  assign out_index       = lane.index;
  assign out_re          = lane.re;
  assign out_im          = lane.im;

  aq_replica #(
      .WIDEBAND(WIDEBAND)
  ) u_replica (
      .clk    (clk),
      .rst_n  (rst_n),
      .cmd    (cmd),
      .snap   (snap),
      .chip_wr(chip_wr),
      .lane   (lane)
  );

endmodule
