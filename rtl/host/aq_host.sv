// =============================================================================
// aq_host.sv  Register port, AXI4 manager and job intake
// =============================================================================

module aq_host
  import aq_pkg::*;
#(
    parameter bit WIDEBAND = 1'b0
) (
    input logic clk,
    input logic rst_n,

    // AXI4-Lite register port
    input  logic                   s_axil_awvalid,
    output logic                   s_axil_awready,
    input  logic [AXIL_ADDR_W-1:0] s_axil_awaddr,
    input  logic [            2:0] s_axil_awprot,
    input  logic                   s_axil_wvalid,
    output logic                   s_axil_wready,
    input  logic [AXIL_DATA_W-1:0] s_axil_wdata,
    input  logic [            3:0] s_axil_wstrb,
    output logic                   s_axil_bvalid,
    input  logic                   s_axil_bready,
    output logic [            1:0] s_axil_bresp,
    input  logic                   s_axil_arvalid,
    output logic                   s_axil_arready,
    input  logic [AXIL_ADDR_W-1:0] s_axil_araddr,
    input  logic [            2:0] s_axil_arprot,
    output logic                   s_axil_rvalid,
    input  logic                   s_axil_rready,
    output logic [AXIL_DATA_W-1:0] s_axil_rdata,
    output logic [            1:0] s_axil_rresp,

    // AXI4 manager
    output logic                  m_axi_awvalid,
    input  logic                  m_axi_awready,
    output logic [  AXI_ID_W-1:0] m_axi_awid,
    output logic [AXI_ADDR_W-1:0] m_axi_awaddr,
    output logic [           7:0] m_axi_awlen,
    output logic [           2:0] m_axi_awsize,
    output logic [           1:0] m_axi_awburst,
    output logic                  m_axi_awlock,
    output logic [           3:0] m_axi_awcache,
    output logic [           2:0] m_axi_awprot,
    output logic                  m_axi_wvalid,
    input  logic                  m_axi_wready,
    output logic [AXI_DATA_W-1:0] m_axi_wdata,
    output logic [           7:0] m_axi_wstrb,
    output logic                  m_axi_wlast,
    input  logic                  m_axi_bvalid,
    output logic                  m_axi_bready,
    input  logic [  AXI_ID_W-1:0] m_axi_bid,
    input  logic [           1:0] m_axi_bresp,
    output logic                  m_axi_arvalid,
    input  logic                  m_axi_arready,
    output logic [  AXI_ID_W-1:0] m_axi_arid,
    output logic [AXI_ADDR_W-1:0] m_axi_araddr,
    output logic [           7:0] m_axi_arlen,
    output logic [           2:0] m_axi_arsize,
    output logic [           1:0] m_axi_arburst,
    output logic                  m_axi_arlock,
    output logic [           3:0] m_axi_arcache,
    output logic [           2:0] m_axi_arprot,
    input  logic                  m_axi_rvalid,
    output logic                  m_axi_rready,
    input  logic [  AXI_ID_W-1:0] m_axi_rid,
    input  logic [AXI_DATA_W-1:0] m_axi_rdata,
    input  logic [           1:0] m_axi_rresp,
    input  logic                  m_axi_rlast,

    output logic irq,

    // engine side
    aq_job_if.host         job,
    aq_record_if.host      rec,
    aq_capture_ctl_if.host cap,
    aq_chip_wr_if.writer   chip_wr
);

  // ---------------------------------------------------------------------------
  // Fixed manager attributes
  // ---------------------------------------------------------------------------
  localparam logic [2:0] SIZE_8_BYTES = 3'd3;
  localparam logic [1:0] BURST_INCR = 2'b01;
  localparam logic [3:0] CACHE_MODIFY = 4'b0011;

  assign m_axi_awid    = '0;
  assign m_axi_awsize  = SIZE_8_BYTES;
  assign m_axi_awburst = BURST_INCR;
  assign m_axi_awlock  = 1'b0;
  assign m_axi_awcache = CACHE_MODIFY;
  assign m_axi_awprot  = '0;
  assign m_axi_wstrb   = '1;
  assign m_axi_arid    = '0;
  assign m_axi_arsize  = SIZE_8_BYTES;
  assign m_axi_arburst = BURST_INCR;
  assign m_axi_arlock  = 1'b0;
  assign m_axi_arcache = CACHE_MODIFY;
  assign m_axi_arprot  = '0;

  // Protection, strobes and IDs carry nothing for this engine
  logic unused_inputs;
  assign unused_inputs = ^{s_axil_awprot, s_axil_wstrb, s_axil_arprot, m_axi_bid, m_axi_rid};

  // ---------------------------------------------------------------------------
  // Wiring
  // ---------------------------------------------------------------------------
  logic                    enable;
  logic                    resume;
  logic [  AXI_ADDR_W-1:0] desc_base;
  logic [RING_INDEX_W-1:0] desc_size;
  logic [RING_INDEX_W-1:0] desc_prod;
  logic [RING_INDEX_W-1:0] desc_cons;
  logic [  AXI_ADDR_W-1:0] res_base;
  logic [RING_INDEX_W-1:0] res_size;
  logic [RING_INDEX_W-1:0] res_cons;
  logic [RING_INDEX_W-1:0] res_prod;
  logic                    halted;
  logic                    fetch_busy;
  logic                    record_busy;
  logic                    record_event;
  logic                    error_event;
  logic                    zero_power_event;
  logic [    IRQ_BITS-1:0] events;
  logic                    fetch_rready;
  logic                    record_bready;

  // Ports take nothing while the clk domain is in reset
  assign m_axi_rready = rst_n && fetch_rready;
  assign m_axi_bready = rst_n && record_bready;

  always_comb begin
    events                       = '0;
    events[IRQ_RECORD]           = record_event;
    events[IRQ_ERROR]            = error_event;
    events[IRQ_CAPTURE_DONE]     = cap.done_event;
    events[IRQ_CAPTURE_OVERFLOW] = cap.overflow_event;
    events[IRQ_ABORT_DROPPED]    = rec.abort_dropped;
    events[IRQ_CAPTURE_GAP]      = cap.gap_event;
    events[IRQ_OVERRUN]          = cap.overrun_event;
    events[IRQ_ZERO_POWER]       = zero_power_event;
  end

  // ---------------------------------------------------------------------------
  // Units
  // ---------------------------------------------------------------------------
  aq_host_regs #(
      .WIDEBAND(WIDEBAND)
  ) u_regs (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_awaddr (s_axil_awaddr),
      .s_axil_wvalid (s_axil_wvalid),
      .s_axil_wready (s_axil_wready),
      .s_axil_wdata  (s_axil_wdata),
      .s_axil_bvalid (s_axil_bvalid),
      .s_axil_bready (s_axil_bready),
      .s_axil_bresp  (s_axil_bresp),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_araddr (s_axil_araddr),
      .s_axil_rvalid (s_axil_rvalid),
      .s_axil_rready (s_axil_rready),
      .s_axil_rdata  (s_axil_rdata),
      .s_axil_rresp  (s_axil_rresp),
      .enable        (enable),
      .resume        (resume),
      .desc_base     (desc_base),
      .desc_size     (desc_size),
      .desc_prod     (desc_prod),
      .res_base      (res_base),
      .res_size      (res_size),
      .res_cons      (res_cons),
      .abort_request (rec.abort_request),
      .engine_busy   (fetch_busy || record_busy || rec.busy),
      .halted        (halted),
      .desc_cons     (desc_cons),
      .res_prod      (res_prod),
      .current_seq   (rec.current_seq),
      .abort_taken   (rec.abort_taken),
      .abort_dropped (rec.abort_dropped),
      .abort_seq     (rec.abort_seq),
      .events        (events),
      .cap           (cap),
      .irq           (irq)
  );

  aq_host_fetch #(
      .WIDEBAND(WIDEBAND)
  ) u_fetch (
      .clk          (clk),
      .rst_n        (rst_n),
      .enable       (enable),
      .desc_base    (desc_base),
      .desc_size    (desc_size),
      .desc_prod    (desc_prod),
      .desc_cons    (desc_cons),
      .busy         (fetch_busy),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_araddr (m_axi_araddr),
      .m_axi_arlen  (m_axi_arlen),
      .m_axi_rvalid (m_axi_rvalid),
      .m_axi_rready (fetch_rready),
      .m_axi_rdata  (m_axi_rdata),
      .m_axi_rresp  (m_axi_rresp),
      .m_axi_rlast  (m_axi_rlast),
      .chip_wr      (chip_wr),
      .job          (job)
  );

  aq_host_record u_record (
      .clk             (clk),
      .rst_n           (rst_n),
      .res_base        (res_base),
      .res_size        (res_size),
      .res_cons        (res_cons),
      .res_prod        (res_prod),
      .resume          (resume),
      .halted          (halted),
      .busy            (record_busy),
      .record_event    (record_event),
      .error_event     (error_event),
      .zero_power_event(zero_power_event),
      .m_axi_awvalid   (m_axi_awvalid),
      .m_axi_awready   (m_axi_awready),
      .m_axi_awaddr    (m_axi_awaddr),
      .m_axi_awlen     (m_axi_awlen),
      .m_axi_wvalid    (m_axi_wvalid),
      .m_axi_wready    (m_axi_wready),
      .m_axi_wdata     (m_axi_wdata),
      .m_axi_wlast     (m_axi_wlast),
      .m_axi_bvalid    (m_axi_bvalid),
      .m_axi_bready    (record_bready),
      .m_axi_bresp     (m_axi_bresp),
      .rec_valid       (rec.valid),
      .rec_ready       (rec.ready),
      .rec_data        (rec.data)
  );

endmodule
