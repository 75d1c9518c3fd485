// =============================================================================
// aq_ram_1r1w_chk.sv  Assertions for aq_ram_1r1w
// =============================================================================

module aq_ram_1r1w_chk #(
    parameter int DEPTH,
    parameter int WIDTH
) (
    input logic                     clk,
    input logic                     wr_en,
    input logic [$clog2(DEPTH)-1:0] wr_addr,
    input logic                     rd_en,
    input logic [$clog2(DEPTH)-1:0] rd_addr
);

  if (DEPTH < 2) begin : gen_depth_check
    $error("aq_ram_1r1w needs DEPTH >= 2");
  end

  if (WIDTH < 1) begin : gen_width_check
    $error("aq_ram_1r1w needs WIDTH >= 1");
  end

  // ---------------------------------------------------------------------------
  // Arming
  // ---------------------------------------------------------------------------
  // The wrapper has no reset, so each check starts once its enable has been
  // seen low, as it is while the logic driving it is in reset. A port that is
  // used but never armed is reported at the end of the run.
  // Checker state needs a start value because the wrapper has no reset
  /* verilator lint_off PROCASSINIT */
  logic wr_armed = 1'b0;
  logic rd_armed = 1'b0;
  int   wr_used = 0;
  int   rd_used = 0;
  /* verilator lint_on PROCASSINIT */

  always_ff @(posedge clk) begin
    if (!wr_en) begin
      wr_armed <= 1'b1;
    end
    if (!rd_en) begin
      rd_armed <= 1'b1;
    end
    if (wr_en) begin
      wr_used <= wr_used + 1;
    end
    if (rd_en) begin
      rd_used <= rd_used + 1;
    end
  end

  final begin
    if ((wr_used > 0 && !wr_armed) || (rd_used > 0 && !rd_armed)) begin
      $error("aq_ram_1r1w_chk %m: an enable was never low, checks did not run");
    end
  end

  // ---------------------------------------------------------------------------
  // Access rules
  // ---------------------------------------------------------------------------
  write_address_in_range :
  assert property (@(posedge clk) wr_armed && wr_en |-> int'(wr_addr) < DEPTH);

  read_address_in_range :
  assert property (@(posedge clk) rd_armed && rd_en |-> int'(rd_addr) < DEPTH);

  // The model returns the old word on a collision, but the macros promise nothing
  no_read_write_collision :
  assert property (@(posedge clk) wr_armed && rd_armed && wr_en && rd_en |-> wr_addr != rd_addr);

endmodule

bind aq_ram_1r1w aq_ram_1r1w_chk #(
    .DEPTH(DEPTH),
    .WIDTH(WIDTH)
) u_aq_ram_1r1w_chk (
    .clk    (clk),
    .wr_en  (wr_en),
    .wr_addr(wr_addr),
    .rd_en  (rd_en),
    .rd_addr(rd_addr)
);
