// =============================================================================
// aq_async_fifo.sv  Dual-clock FIFO with Gray pointers and reset handshake
// =============================================================================

module aq_async_fifo #(
    parameter int WIDTH,
    parameter int ADDR_W
) (
    input  logic             wr_clk,
    input  logic             wr_rst_n,
    input  logic             wr_valid,
    output logic             wr_ready,
    input  logic [WIDTH-1:0] wr_data,
    output logic             wr_in_reset,
    input  logic             rd_clk,
    input  logic             rd_rst_n,
    output logic             rd_valid,
    input  logic             rd_ready,
    output logic [WIDTH-1:0] rd_data,
    output logic             rd_in_reset
);

  localparam int DEPTH = 2 ** ADDR_W;
  localparam int PTR_W = ADDR_W + 1;

  // Full when the two top bits differ and the rest match
  localparam logic [PTR_W-1:0] FULL_MASK = PTR_W'(3) << (ADDR_W - 1);

  if (ADDR_W < 1) begin : gen_addr_check
    $error("aq_async_fifo needs ADDR_W >= 1");
  end

  // ---------------------------------------------------------------------------
  // Storage
  // ---------------------------------------------------------------------------
  logic [WIDTH-1:0] slot      [DEPTH];

  logic [PTR_W-1:0] wr_bin_q;
  logic [PTR_W-1:0] wr_gray_q;
  logic [PTR_W-1:0] rd_bin_q;
  logic [PTR_W-1:0] rd_gray_q;
  logic             push;
  logic             pop;

  always_ff @(posedge wr_clk) begin
    if (push) begin
      slot[wr_bin_q[ADDR_W-1:0]] <= wr_data;
    end
  end

  assign rd_data = slot[rd_bin_q[ADDR_W-1:0]];

  // ---------------------------------------------------------------------------
  // Reset handshake
  // ---------------------------------------------------------------------------
  // A reset of either side sets hold, then runs a four-phase req and ack with
  // the other side. Both lines keep their four-phase rules through a reset of
  // their own side, so an ack is never taken for a later req. A pointer is
  // cleared only while the other side's hold, req or ack is seen, because that
  // side is then in reset and holds its copy of the pointer at zero.
  logic wr_hold_q;
  logic wr_pending_q;
  logic wr_req_q;
  logic wr_ack_q;
  logic wr_in_reset_q;
  logic wr_pending_next;
  logic wr_req_next;
  logic wr_sees_rd_hold;
  logic wr_sees_rd_req;
  logic wr_sees_rd_ack;
  logic wr_clear;

  logic rd_hold_q;
  logic rd_pending_q;
  logic rd_req_q;
  logic rd_ack_q;
  logic rd_in_reset_q;
  logic rd_pending_next;
  logic rd_req_next;
  logic rd_sees_wr_hold;
  logic rd_sees_wr_req;
  logic rd_sees_wr_ack;
  logic rd_clear;

  // No reset on the flag synchronizers, so that a reset of one side does not
  // show it false flags of the other. At power-up both resets must be held
  // together for 16 clocks of the slower side to flush them.
  aq_sync #(
      .WIDTH(3)
  ) u_rd_flags_sync (
      .clk  (wr_clk),
      .rst_n(1'b1),
      .d    ({rd_hold_q, rd_req_q, rd_ack_q}),
      .q    ({wr_sees_rd_hold, wr_sees_rd_req, wr_sees_rd_ack})
  );

  aq_sync #(
      .WIDTH(3)
  ) u_wr_flags_sync (
      .clk  (rd_clk),
      .rst_n(1'b1),
      .d    ({wr_hold_q, wr_req_q, wr_ack_q}),
      .q    ({rd_sees_wr_hold, rd_sees_wr_req, rd_sees_wr_ack})
  );

  // Write-side flags
  always_comb begin
    wr_req_next     = wr_req_q;
    wr_pending_next = wr_pending_q || !wr_rst_n;
    if (wr_req_q && wr_sees_rd_ack) begin
      wr_req_next = 1'b0;
    end else if (!wr_req_q && wr_pending_q && !wr_sees_rd_ack && wr_rst_n) begin
      wr_req_next     = 1'b1;
      wr_pending_next = 1'b0;
    end
  end

  always_ff @(posedge wr_clk) begin
    wr_req_q     <= wr_req_next;
    wr_ack_q     <= (wr_in_reset_q || !wr_rst_n) && wr_sees_rd_req;
    wr_pending_q <= wr_pending_next;
    wr_hold_q    <= wr_pending_next || wr_req_next;
  end

  always_ff @(posedge wr_clk) begin
    if (!wr_rst_n) begin
      wr_in_reset_q <= 1'b1;
    end else begin
      wr_in_reset_q <= wr_hold_q || wr_req_q || wr_ack_q || wr_pending_q ||
                       wr_sees_rd_hold || wr_sees_rd_req || wr_sees_rd_ack;
    end
  end

  // Read-side flags
  always_comb begin
    rd_req_next     = rd_req_q;
    rd_pending_next = rd_pending_q || !rd_rst_n;
    if (rd_req_q && rd_sees_wr_ack) begin
      rd_req_next = 1'b0;
    end else if (!rd_req_q && rd_pending_q && !rd_sees_wr_ack && rd_rst_n) begin
      rd_req_next     = 1'b1;
      rd_pending_next = 1'b0;
    end
  end

  always_ff @(posedge rd_clk) begin
    rd_req_q     <= rd_req_next;
    rd_ack_q     <= (rd_in_reset_q || !rd_rst_n) && rd_sees_wr_req;
    rd_pending_q <= rd_pending_next;
    rd_hold_q    <= rd_pending_next || rd_req_next;
  end

  always_ff @(posedge rd_clk) begin
    if (!rd_rst_n) begin
      rd_in_reset_q <= 1'b1;
    end else begin
      rd_in_reset_q <= rd_hold_q || rd_req_q || rd_ack_q || rd_pending_q ||
                       rd_sees_wr_hold || rd_sees_wr_req || rd_sees_wr_ack;
    end
  end

  assign wr_in_reset = !wr_rst_n || wr_in_reset_q;
  assign rd_in_reset = !rd_rst_n || rd_in_reset_q;

  assign wr_clear = wr_in_reset_q && (wr_sees_rd_hold || wr_sees_rd_req || wr_sees_rd_ack);
  assign rd_clear = rd_in_reset_q && (rd_sees_wr_hold || rd_sees_wr_req || rd_sees_wr_ack);

  // ---------------------------------------------------------------------------
  // Write side
  // ---------------------------------------------------------------------------
  logic             wr_sync_rst_n;
  logic [PTR_W-1:0] wr_sees_rd_gray;
  logic             wr_full;

  assign wr_sync_rst_n = wr_rst_n && !wr_in_reset_q;

  aq_sync #(
      .WIDTH(PTR_W)
  ) u_rd_gray_sync (
      .clk  (wr_clk),
      .rst_n(wr_sync_rst_n),
      .d    (rd_gray_q),
      .q    (wr_sees_rd_gray)
  );

  assign wr_full  = (wr_gray_q == (wr_sees_rd_gray ^ FULL_MASK));
  assign wr_ready = !wr_in_reset && !wr_full;
  assign push     = wr_valid && wr_ready;

  // Pointers are cleared by the handshake that the reset starts, never by the
  // reset itself, so the other side never samples a jump.
  always_ff @(posedge wr_clk) begin
    if (wr_clear) begin
      wr_bin_q  <= '0;
      wr_gray_q <= '0;
    end else if (push) begin
      wr_bin_q  <= wr_bin_q + 1'b1;
      wr_gray_q <= (wr_bin_q + 1'b1) ^ ((wr_bin_q + 1'b1) >> 1);
    end
  end

  // ---------------------------------------------------------------------------
  // Read side
  // ---------------------------------------------------------------------------
  logic             rd_sync_rst_n;
  logic [PTR_W-1:0] rd_sees_wr_gray;
  logic             rd_empty;

  assign rd_sync_rst_n = rd_rst_n && !rd_in_reset_q;

  aq_sync #(
      .WIDTH(PTR_W)
  ) u_wr_gray_sync (
      .clk  (rd_clk),
      .rst_n(rd_sync_rst_n),
      .d    (wr_gray_q),
      .q    (rd_sees_wr_gray)
  );

  assign rd_empty = (rd_gray_q == rd_sees_wr_gray);
  assign rd_valid = !rd_in_reset && !rd_empty;
  assign pop      = rd_valid && rd_ready;

  always_ff @(posedge rd_clk) begin
    if (rd_clear) begin
      rd_bin_q  <= '0;
      rd_gray_q <= '0;
    end else if (pop) begin
      rd_bin_q  <= rd_bin_q + 1'b1;
      rd_gray_q <= (rd_bin_q + 1'b1) ^ ((rd_bin_q + 1'b1) >> 1);
    end
  end

endmodule
