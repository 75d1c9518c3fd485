// =============================================================================
// aq_host_chk.sv  Host protocol and ring assertions
// =============================================================================

module aq_host_chk
  import aq_pkg::*;
(
    input logic                    clk,
    input logic                    rst_n,
    input logic                    m_axi_awvalid,
    input logic                    m_axi_awready,
    input logic [  AXI_ADDR_W-1:0] m_axi_awaddr,
    input logic [             7:0] m_axi_awlen,
    input logic                    m_axi_wvalid,
    input logic                    m_axi_wready,
    input logic                    m_axi_arvalid,
    input logic                    m_axi_arready,
    input logic [  AXI_ADDR_W-1:0] m_axi_araddr,
    input logic [             7:0] m_axi_arlen,
    input logic                    m_axi_rvalid,
    input logic                    m_axi_rready,
    input logic                    m_axi_rlast,
    input logic                    s_axil_bvalid,
    input logic                    s_axil_bready,
    input logic [             1:0] s_axil_bresp,
    input logic                    s_axil_rvalid,
    input logic                    s_axil_rready,
    input logic [RING_INDEX_W-1:0] res_prod,
    input logic [RING_INDEX_W-1:0] res_size,
    input logic                    ring_full,
    input logic                    record_busy,
    input logic                    halted,
    input logic                    resume,
    input logic                    write_fire,
    input logic                    start_refused,
    input logic [             1:0] cap_mode,
    input logic                    cap_start,
    input logic                    cap_start_ready
);

  localparam int PAGE_BYTES = 4096;
  localparam int MAX_READS = 4;

  logic [ 3:0] reads_open;
  logic [12:0] ar_end;
  logic [12:0] aw_end;

  assign ar_end = {1'b0, m_axi_araddr[11:0]} + {2'b0, m_axi_arlen, 3'b111};
  assign aw_end = {1'b0, m_axi_awaddr[11:0]} + {2'b0, m_axi_awlen, 3'b111};

  always_ff @(posedge clk) begin
    if (!rst_n) reads_open <= '0;
    else
      reads_open <= reads_open + 4'(m_axi_arvalid && m_axi_arready)
                       - 4'(m_axi_rvalid && m_axi_rready && m_axi_rlast);
  end

  // ---------------------------------------------------------------------------
  // Manager requests
  // ---------------------------------------------------------------------------
  ar_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_arvalid && !m_axi_arready |=> m_axi_arvalid && $stable(
      m_axi_araddr
  ) && $stable(
      m_axi_arlen
  ));

  aw_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_awvalid && !m_axi_awready |=> m_axi_awvalid && $stable(
      m_axi_awaddr
  ) && $stable(
      m_axi_awlen
  ));

  w_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_wvalid && !m_axi_wready |=> m_axi_wvalid);

  ar_burst_limit :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_arvalid |-> m_axi_arlen < 8'(MAX_BURST));

  aw_burst_limit :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_awvalid |-> m_axi_awlen < 8'(MAX_BURST));

  ar_no_page_cross :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_arvalid |-> ar_end < 13'(PAGE_BYTES));

  aw_no_page_cross :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_awvalid |-> aw_end < 13'(PAGE_BYTES));

  ar_aligned :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_arvalid |-> m_axi_araddr[2:0] == 3'b000);

  reads_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) reads_open <= 4'(MAX_READS));

  // ---------------------------------------------------------------------------
  // Register port responses
  // ---------------------------------------------------------------------------
  b_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid);

  r_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_axil_rvalid && !s_axil_rready |=> s_axil_rvalid);

  b_resp_held :
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_bvalid && !s_axil_bready |=> $stable(
      s_axil_bresp
  ));

  // ---------------------------------------------------------------------------
  // Capture START
  // ---------------------------------------------------------------------------
  start_only_when_ready :
  assert property (@(posedge clk) disable iff (!rst_n) cap_start |-> $past(cap_start_ready));

  refused_start_ignored :
  assert property (@(posedge clk) disable iff (!rst_n)
    write_fire && start_refused |=>
      s_axil_bvalid && s_axil_bresp == 2'b10 && !cap_start && $stable(
      cap_mode
  ));

  // ---------------------------------------------------------------------------
  // Result ring
  // ---------------------------------------------------------------------------
  prod_in_ring :
  assert property (@(posedge clk) disable iff (!rst_n) res_size != '0 && $changed(
      res_prod
  ) |-> res_prod < res_size);

  prod_steps_by_one :
  assert property (@(posedge clk) disable iff (!rst_n) $changed(
      res_prod
  ) |-> res_prod == $past(
      res_prod
  ) + 1'b1 || res_prod == '0);

  // ---------------------------------------------------------------------------
  // Cover points
  // ---------------------------------------------------------------------------
  // Ring space is checked only ahead of the address, so a full ring with the
  // writer busy and not halted means a record waits for space.
  cp_host_result_ring_full :
  cover property (@(posedge clk) disable iff (!rst_n) ring_full && record_busy && !halted);

  cp_host_record_error_then_resume :
  cover property (@(posedge clk) disable iff (!rst_n) halted && resume);

  cp_host_start_refused :
  cover property (@(posedge clk) disable iff (!rst_n) write_fire && start_refused);

endmodule

bind aq_host aq_host_chk u_host_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .m_axi_awvalid  (m_axi_awvalid),
    .m_axi_awready  (m_axi_awready),
    .m_axi_awaddr   (m_axi_awaddr),
    .m_axi_awlen    (m_axi_awlen),
    .m_axi_wvalid   (m_axi_wvalid),
    .m_axi_wready   (m_axi_wready),
    .m_axi_arvalid  (m_axi_arvalid),
    .m_axi_arready  (m_axi_arready),
    .m_axi_araddr   (m_axi_araddr),
    .m_axi_arlen    (m_axi_arlen),
    .m_axi_rvalid   (m_axi_rvalid),
    .m_axi_rready   (m_axi_rready),
    .m_axi_rlast    (m_axi_rlast),
    .s_axil_bvalid  (s_axil_bvalid),
    .s_axil_bready  (s_axil_bready),
    .s_axil_bresp   (s_axil_bresp),
    .s_axil_rvalid  (s_axil_rvalid),
    .s_axil_rready  (s_axil_rready),
    .res_prod       (res_prod),
    .res_size       (res_size),
    .ring_full      (u_record.ring_full),
    .record_busy    (u_record.busy),
    .halted         (halted),
    .resume         (resume),
    .write_fire     (u_regs.write_fire),
    .start_refused  (u_regs.start_refused),
    .cap_mode       (u_regs.cap_mode),
    .cap_start      (cap.start),
    .cap_start_ready(cap.start_ready)
);
