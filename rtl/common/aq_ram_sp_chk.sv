// =============================================================================
// aq_ram_sp_chk.sv  Assertions for aq_ram_sp
// =============================================================================

module aq_ram_sp_chk #(
    parameter int DEPTH,
    parameter int WIDTH,
    parameter int READ_LATENCY
) (
    input logic                     clk,
    input logic                     en,
    input logic                     we,
    input logic [$clog2(DEPTH)-1:0] addr,
    input logic [        WIDTH-1:0] rd_data
);

  if (DEPTH < 2) begin : gen_depth_check
    $error("aq_ram_sp needs DEPTH >= 2");
  end

  if (WIDTH < 1) begin : gen_width_check
    $error("aq_ram_sp needs WIDTH >= 1");
  end

  // The ASAP7 wrapper has at most two read registers after the macros
  if (READ_LATENCY < 1 || READ_LATENCY > 3) begin : gen_latency_check
    $error("aq_ram_sp needs READ_LATENCY of 1 to 3");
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

  // ---------------------------------------------------------------------------
  // Read latency
  // ---------------------------------------------------------------------------
  // The read data may change only READ_LATENCY clocks after a read, and holds
  // through writes and idle clocks.
  read_data_held :
  assert property (@(posedge clk) armed && $past(
      armed, READ_LATENCY
  ) && !$past(
      en && !we, READ_LATENCY
  ) |-> $stable(
      rd_data
  ));

endmodule

bind aq_ram_sp aq_ram_sp_chk #(
    .DEPTH       (DEPTH),
    .WIDTH       (WIDTH),
    .READ_LATENCY(READ_LATENCY)
) u_aq_ram_sp_chk (
    .clk    (clk),
    .en     (en),
    .we     (we),
    .addr   (addr),
    .rd_data(rd_data)
);
