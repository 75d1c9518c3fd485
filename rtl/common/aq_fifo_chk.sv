// =============================================================================
// aq_fifo_chk.sv  Assertions for aq_fifo
// =============================================================================

module aq_fifo_chk #(
    parameter int WIDTH,
    parameter int DEPTH
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       in_valid,
    input logic                       in_ready,
    input logic                       out_valid,
    input logic                       out_ready,
    input logic [          WIDTH-1:0] out_data,
    input logic [$clog2(DEPTH+1)-1:0] count
);

  localparam int COUNT_W = $clog2(DEPTH + 1);

  logic             push;
  logic             pop;

  int               count_now;
  int               count_next;
  int               count_next_before;
  logic [WIDTH-1:0] out_data_before;

  always_ff @(posedge clk) begin
    count_next_before <= count_next;
    out_data_before   <= out_data;
  end

  assign push       = in_valid && in_ready;
  assign pop        = out_valid && out_ready;
  assign count_now  = int'(count);
  assign count_next = int'(count) + int'(push) - int'(pop);

  // ---------------------------------------------------------------------------
  // Occupancy
  // ---------------------------------------------------------------------------
  count_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) int'(count) <= DEPTH);

  no_push_when_full :
  assert property (@(posedge clk) disable iff (!rst_n) count == COUNT_W'(DEPTH) |-> !in_ready);

  no_pop_when_empty :
  assert property (@(posedge clk) disable iff (!rst_n) count == '0 |-> !out_valid);

  ready_unless_full :
  assert property (@(posedge clk) disable iff (!rst_n) count != COUNT_W'(DEPTH) |-> in_ready);

  valid_unless_empty :
  assert property (@(posedge clk) disable iff (!rst_n) count != '0 |-> out_valid);

  count_follows_handshakes :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n |=> count_now == count_next_before);

  empty_after_reset :
  assert property (@(posedge clk) !rst_n |=> count == '0);

  // ---------------------------------------------------------------------------
  // Output handshake
  // ---------------------------------------------------------------------------
  out_held_until_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
    out_valid && !out_ready |=> out_valid && out_data == out_data_before);

endmodule

bind aq_fifo aq_fifo_chk #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_aq_fifo_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (in_valid),
    .in_ready (in_ready),
    .out_valid(out_valid),
    .out_ready(out_ready),
    .out_data (out_data),
    .count    (count)
);
