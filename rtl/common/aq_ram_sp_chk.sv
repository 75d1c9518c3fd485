// =============================================================================
// aq_ram_sp_chk.sv  Assertions for aq_ram_sp
// =============================================================================

module aq_ram_sp_chk #(
    parameter int DEPTH,
    parameter int WIDTH
) (
    input logic                     clk,
    input logic                     en,
    input logic [$clog2(DEPTH)-1:0] addr
);

  if (DEPTH < 2) begin : gen_depth_check
    $error("aq_ram_sp needs DEPTH >= 2");
  end

  if (WIDTH < 1) begin : gen_width_check
    $error("aq_ram_sp needs WIDTH >= 1");
  end

  // ---------------------------------------------------------------------------
  // Arming
  // ---------------------------------------------------------------------------
  // The wrapper has no reset, so checks start once the enable has been seen
  // low, as it is while the logic driving it is in reset. A RAM that is used
  // but never armed is reported at the end of the run.
  // Checker state needs a start value because the wrapper has no reset
  /* verilator lint_off PROCASSINIT */
  logic armed = 1'b0;
  int   used = 0;
  /* verilator lint_on PROCASSINIT */

  always_ff @(posedge clk) begin
    if (!en) begin
      armed <= 1'b1;
    end
    if (en) begin
      used <= used + 1;
    end
  end

  final begin
    if (used > 0 && !armed) begin
      $error("aq_ram_sp_chk %m: enable never low, checks did not run");
    end
  end

  // ---------------------------------------------------------------------------
  // Access rules
  // ---------------------------------------------------------------------------
  address_in_range :
  assert property (@(posedge clk) armed && en |-> int'(addr) < DEPTH);

endmodule

bind aq_ram_sp aq_ram_sp_chk #(
    .DEPTH(DEPTH),
    .WIDTH(WIDTH)
) u_aq_ram_sp_chk (
    .clk (clk),
    .en  (en),
    .addr(addr)
);
