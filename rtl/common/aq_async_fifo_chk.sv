// =============================================================================
// aq_async_fifo_chk.sv  Assertions for aq_async_fifo
// =============================================================================

module aq_async_fifo_chk #(
    parameter int WIDTH,
    parameter int ADDR_W
) (
    input logic             wr_clk,
    input logic             wr_rst_n,
    input logic             wr_ready,
    input logic             wr_in_reset,
    input logic             wr_in_reset_q,
    input logic             wr_req_q,
    input logic             wr_ack_q,
    input logic             wr_sees_rd_hold,
    input logic             wr_sees_rd_req,
    input logic             wr_sees_rd_ack,
    input logic             wr_full,
    input logic [ ADDR_W:0] wr_bin_q,
    input logic [ ADDR_W:0] wr_gray_q,
    input logic             rd_clk,
    input logic             rd_rst_n,
    input logic             rd_valid,
    input logic             rd_ready,
    input logic [WIDTH-1:0] rd_data,
    input logic             rd_in_reset,
    input logic             rd_in_reset_q,
    input logic             rd_req_q,
    input logic             rd_ack_q,
    input logic             rd_sees_wr_hold,
    input logic             rd_sees_wr_req,
    input logic             rd_sees_wr_ack,
    input logic             rd_empty,
    input logic [ ADDR_W:0] rd_bin_q,
    input logic [ ADDR_W:0] rd_gray_q
);

  localparam int PTR_W = ADDR_W + 1;

  // ---------------------------------------------------------------------------
  // Previous-cycle values
  // ---------------------------------------------------------------------------
  logic [PTR_W-1:0] wr_bin_before;
  logic [PTR_W-1:0] wr_gray_before;
  logic             wr_saw_read_side;
  logic [PTR_W-1:0] rd_bin_before;
  logic [PTR_W-1:0] rd_gray_before;
  logic             rd_saw_write_side;
  logic [WIDTH-1:0] rd_data_before;

  always_ff @(posedge wr_clk) begin
    wr_bin_before    <= wr_bin_q;
    wr_gray_before   <= wr_gray_q;
    wr_saw_read_side <= wr_sees_rd_hold || wr_sees_rd_req || wr_sees_rd_ack;
  end

  always_ff @(posedge rd_clk) begin
    rd_bin_before     <= rd_bin_q;
    rd_gray_before    <= rd_gray_q;
    rd_saw_write_side <= rd_sees_wr_hold || rd_sees_wr_req || rd_sees_wr_ack;
    rd_data_before    <= rd_data;
  end

  // ---------------------------------------------------------------------------
  // Write side
  // ---------------------------------------------------------------------------
  wr_enters_reset :
  assert property (@(posedge wr_clk) !wr_rst_n |-> wr_in_reset ##1 wr_in_reset_q);

  wr_no_accept_in_reset :
  assert property (@(posedge wr_clk) wr_in_reset |-> !wr_ready);

  wr_no_accept_when_full :
  assert property (@(posedge wr_clk) wr_full |-> !wr_ready);

  wr_pointer_held_in_reset :
  assert property (@(posedge wr_clk) wr_in_reset_q |=> wr_bin_q == wr_bin_before || wr_bin_q == '0);

  wr_clear_needs_read_side_in_reset :
  assert property (@(posedge wr_clk)
    wr_in_reset_q && wr_bin_q != '0 ##1 wr_bin_q == '0 |-> wr_saw_read_side);

  wr_pointer_steps_by_one :
  assert property (@(posedge wr_clk) disable iff (!wr_rst_n)
    !wr_in_reset_q |=> wr_bin_q == wr_bin_before || wr_bin_q == wr_bin_before + PTR_W'(1));

  wr_gray_one_bit_per_update :
  assert property (@(posedge wr_clk) disable iff (!wr_rst_n) !wr_in_reset_q |=> $countones(
      wr_gray_q ^ wr_gray_before
  ) <= 1);

  wr_gray_matches_binary :
  assert property (@(posedge wr_clk) disable iff (!wr_rst_n)
    !wr_in_reset_q |-> wr_gray_q == (wr_bin_q ^ (wr_bin_q >> 1)));

  wr_req_waits_for_ack_low :
  assert property (@(posedge wr_clk) !wr_req_q && wr_sees_rd_ack |=> !wr_req_q);

  wr_req_held_until_ack :
  assert property (@(posedge wr_clk) wr_req_q && !wr_sees_rd_ack |=> wr_req_q);

  // The ack answers only the other side's req, through a reset of its own side too
  wr_ack_follows_req :
  assert property (@(posedge wr_clk) wr_in_reset && wr_sees_rd_req |=> wr_ack_q);

  wr_ack_only_for_req :
  assert property (@(posedge wr_clk) !wr_sees_rd_req |=> !wr_ack_q);

  // ---------------------------------------------------------------------------
  // Read side
  // ---------------------------------------------------------------------------
  rd_enters_reset :
  assert property (@(posedge rd_clk) !rd_rst_n |-> rd_in_reset ##1 rd_in_reset_q);

  rd_no_accept_in_reset :
  assert property (@(posedge rd_clk) rd_in_reset |-> !rd_valid);

  rd_no_pop_when_empty :
  assert property (@(posedge rd_clk) rd_empty |-> !rd_valid);

  rd_pointer_held_in_reset :
  assert property (@(posedge rd_clk) rd_in_reset_q |=> rd_bin_q == rd_bin_before || rd_bin_q == '0);

  rd_clear_needs_write_side_in_reset :
  assert property (@(posedge rd_clk)
    rd_in_reset_q && rd_bin_q != '0 ##1 rd_bin_q == '0 |-> rd_saw_write_side);

  rd_pointer_steps_by_one :
  assert property (@(posedge rd_clk) disable iff (!rd_rst_n)
    !rd_in_reset_q |=> rd_bin_q == rd_bin_before || rd_bin_q == rd_bin_before + PTR_W'(1));

  rd_gray_one_bit_per_update :
  assert property (@(posedge rd_clk) disable iff (!rd_rst_n) !rd_in_reset_q |=> $countones(
      rd_gray_q ^ rd_gray_before
  ) <= 1);

  rd_gray_matches_binary :
  assert property (@(posedge rd_clk) disable iff (!rd_rst_n)
    !rd_in_reset_q |-> rd_gray_q == (rd_bin_q ^ (rd_bin_q >> 1)));

  rd_req_waits_for_ack_low :
  assert property (@(posedge rd_clk) !rd_req_q && rd_sees_wr_ack |=> !rd_req_q);

  rd_req_held_until_ack :
  assert property (@(posedge rd_clk) rd_req_q && !rd_sees_wr_ack |=> rd_req_q);

  // The ack answers only the other side's req, through a reset of its own side too
  rd_ack_follows_req :
  assert property (@(posedge rd_clk) rd_in_reset && rd_sees_wr_req |=> rd_ack_q);

  rd_ack_only_for_req :
  assert property (@(posedge rd_clk) !rd_sees_wr_req |=> !rd_ack_q);

  // ---------------------------------------------------------------------------
  // Output handshake
  // ---------------------------------------------------------------------------
  rd_word_held_until_taken :
  assert property (@(posedge rd_clk) disable iff (rd_in_reset)
    rd_valid && !rd_ready |=> rd_valid && rd_data == rd_data_before);

endmodule

bind aq_async_fifo aq_async_fifo_chk #(
    .WIDTH (WIDTH),
    .ADDR_W(ADDR_W)
) u_aq_async_fifo_chk (
    .wr_clk         (wr_clk),
    .wr_rst_n       (wr_rst_n),
    .wr_ready       (wr_ready),
    .wr_in_reset    (wr_in_reset),
    .wr_in_reset_q  (wr_in_reset_q),
    .wr_req_q       (wr_req_q),
    .wr_ack_q       (wr_ack_q),
    .wr_sees_rd_hold(wr_sees_rd_hold),
    .wr_sees_rd_req (wr_sees_rd_req),
    .wr_sees_rd_ack (wr_sees_rd_ack),
    .wr_full        (wr_full),
    .wr_bin_q       (wr_bin_q),
    .wr_gray_q      (wr_gray_q),
    .rd_clk         (rd_clk),
    .rd_rst_n       (rd_rst_n),
    .rd_valid       (rd_valid),
    .rd_ready       (rd_ready),
    .rd_data        (rd_data),
    .rd_in_reset    (rd_in_reset),
    .rd_in_reset_q  (rd_in_reset_q),
    .rd_req_q       (rd_req_q),
    .rd_ack_q       (rd_ack_q),
    .rd_sees_wr_hold(rd_sees_wr_hold),
    .rd_sees_wr_req (rd_sees_wr_req),
    .rd_sees_wr_ack (rd_sees_wr_ack),
    .rd_empty       (rd_empty),
    .rd_bin_q       (rd_bin_q),
    .rd_gray_q      (rd_gray_q)
);
