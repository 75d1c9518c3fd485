// =============================================================================
// aq_host_fetch_chip_prove.sv  Chip buffer write proof for the descriptor fetch
// =============================================================================

module aq_host_fetch_chip_prove
  import aq_pkg::*;
(
    input logic                    clk,
    input logic                    reset_pick,
    input logic                    enable,
    input logic [  AXI_ADDR_W-1:0] desc_base,
    input logic [RING_INDEX_W-1:0] desc_size,
    input logic [RING_INDEX_W-1:0] desc_prod,
    input logic                    m_axi_arready,
    input logic                    m_axi_rvalid,
    input logic [  AXI_DATA_W-1:0] m_axi_rdata,
    input logic [             1:0] m_axi_rresp,
    input logic                    m_axi_rlast,
    input logic                    job_ready,
    input logic                    job_chip_release
);

  // FETCH_CHIPS by its encoding in the order of the state type
  localparam logic [2:0] STATE_CHIPS = 3'd5;

  // ---------------------------------------------------------------------------
  // Reset
  // ---------------------------------------------------------------------------
  // The first clock is a reset, and any later clock may be one.
  logic first = 1'b1;
  logic rst_n;

  always_ff @(posedge clk) first <= 1'b0;
  assign rst_n = !first && !reset_pick;

  // ---------------------------------------------------------------------------
  // Design
  // ---------------------------------------------------------------------------
  logic                    m_axi_arvalid;
  logic [  AXI_ADDR_W-1:0] m_axi_araddr;
  logic [             7:0] m_axi_arlen;
  logic                    m_axi_rready;
  logic [RING_INDEX_W-1:0] desc_cons;
  logic                    busy;

  aq_chip_wr_if chip_wr ();
  aq_job_if job ();

  assign job.ready        = job_ready;
  assign job.chip_release = job_chip_release;

  aq_host_fetch #(
      .WIDEBAND(1'b0)
  ) u_fetch (
      .clk          (clk),
      .rst_n        (rst_n),
      .enable       (enable),
      .desc_base    (desc_base),
      .desc_size    (desc_size),
      .desc_prod    (desc_prod),
      .desc_cons    (desc_cons),
      .busy         (busy),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_araddr (m_axi_araddr),
      .m_axi_arlen  (m_axi_arlen),
      .m_axi_rvalid (m_axi_rvalid),
      .m_axi_rready (m_axi_rready),
      .m_axi_rdata  (m_axi_rdata),
      .m_axi_rresp  (m_axi_rresp),
      .m_axi_rlast  (m_axi_rlast),
      .chip_wr      (chip_wr),
      .job          (job)
  );

  // ---------------------------------------------------------------------------
  // Reference: one chip write per chip beat, in the next clock
  // ---------------------------------------------------------------------------
  logic                  chip_beat_q;
  logic [AXI_DATA_W-1:0] beat_data_q;

  always_ff @(posedge clk) begin
    chip_beat_q <= rst_n && m_axi_rvalid && m_axi_rready && (u_fetch.state == STATE_CHIPS);
    beat_data_q <= m_axi_rdata;
  end

  always_comb begin
    if (rst_n) begin
      assert (chip_wr.valid == chip_beat_q);
      if (chip_wr.valid) assert (chip_wr.data == beat_data_q);
    end
  end

endmodule
