// =============================================================================
// aq_host_flat.sv  Flat-port shell of aq_host for unit synthesis
// =============================================================================

// Yosys refuses interface ports on the top module, so a unit synthesized
// alone needs flat ports. This shell is not part of any build.

module aq_host_flat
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

    // jobs
    output logic                       job_valid,
    input  logic                       job_ready,
    output status_e                    job_status,
    output logic    [       SEQ_W-1:0] job_seq,
    output logic    [RING_INDEX_W-1:0] job_desc_index,
    output logic    [   JOB_TAG_W-1:0] job_tag,
    output logic    [     EPOCH_W-1:0] job_start_epoch,
    output logic    [    BLOCKS_W-1:0] job_blocks,
    output logic    [     PHASE_W-1:0] job_centre_freq,
    output logic    [     RATIO_W-1:0] job_ratio,
    output logic                       job_chip_buffer,
    input  logic                       job_chip_release,

    // records
    input  logic                                    rec_valid,
    output logic                                    rec_ready,
    input  logic [RECORD_WORDS-1:0][AXI_DATA_W-1:0] rec_data,
    output logic                                    rec_abort_request,
    input  logic                                    rec_abort_dropped,
    input  logic                                    rec_abort_taken,
    input  logic [       SEQ_W-1:0]                 rec_abort_seq,
    input  logic                                    rec_busy,
    input  logic [       SEQ_W-1:0]                 rec_current_seq,

    // capture control
    output capture_mode_e                    cap_mode,
    output logic          [CAP_BLOCKS_W-1:0] cap_one_shot_blocks,
    output logic                             cap_start,
    output logic                             cap_stop,
    input  logic                             cap_running,
    input  logic                             cap_start_ready,
    input  logic                             cap_epoch_valid,
    input  logic          [     EPOCH_W-1:0] cap_newest_epoch,
    input  logic          [     EPOCH_W-1:0] cap_oldest_epoch,
    input  logic                             cap_done_event,
    input  logic                             cap_overflow_event,
    input  logic                             cap_gap_event,
    input  logic                             cap_overrun_event,

    // code chip writes
    output logic                   chip_wr_valid,
    output logic                   chip_wr_buffer,
    output logic [CHIP_ADDR_W-1:0] chip_wr_addr,
    output logic [ AXI_DATA_W-1:0] chip_wr_data
);

  aq_job_if job ();
  aq_record_if rec ();
  aq_capture_ctl_if cap ();
  aq_chip_wr_if chip_wr ();

  // ---------------------------------------------------------------------------
  // Jobs
  // ---------------------------------------------------------------------------
  assign job.ready           = job_ready;
  assign job.chip_release    = job_chip_release;
  assign job_valid           = job.valid;
  assign job_status          = job.status;
  assign job_seq             = job.seq;
  assign job_desc_index      = job.desc_index;
  assign job_tag             = job.tag;
  assign job_start_epoch     = job.start_epoch;
  assign job_blocks          = job.blocks;
  assign job_centre_freq     = job.centre_freq;
  assign job_ratio           = job.ratio;
  assign job_chip_buffer     = job.chip_buffer;

  // ---------------------------------------------------------------------------
  // Records
  // ---------------------------------------------------------------------------
  assign rec.valid           = rec_valid;
  assign rec.data            = rec_data;
  assign rec.abort_dropped   = rec_abort_dropped;
  assign rec.abort_taken     = rec_abort_taken;
  assign rec.abort_seq       = rec_abort_seq;
  assign rec.busy            = rec_busy;
  assign rec.current_seq     = rec_current_seq;
  assign rec_ready           = rec.ready;
  assign rec_abort_request   = rec.abort_request;

  // ---------------------------------------------------------------------------
  // Capture
  // ---------------------------------------------------------------------------
  assign cap.running         = cap_running;
  assign cap.start_ready     = cap_start_ready;
  assign cap.epoch_valid     = cap_epoch_valid;
  assign cap.newest_epoch    = cap_newest_epoch;
  assign cap.oldest_epoch    = cap_oldest_epoch;
  assign cap.done_event      = cap_done_event;
  assign cap.overflow_event  = cap_overflow_event;
  assign cap.gap_event       = cap_gap_event;
  assign cap.overrun_event   = cap_overrun_event;
  assign cap_mode            = cap.mode;
  assign cap_one_shot_blocks = cap.one_shot_blocks;
  assign cap_start           = cap.start;
  assign cap_stop            = cap.stop;

  // ---------------------------------------------------------------------------
  // Code chips
  // ---------------------------------------------------------------------------
  assign chip_wr_valid       = chip_wr.valid;
  assign chip_wr_buffer      = chip_wr.buffer;
  assign chip_wr_addr        = chip_wr.addr;
  assign chip_wr_data        = chip_wr.data;

  aq_host #(
      .WIDEBAND(WIDEBAND)
  ) u_host (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_awaddr (s_axil_awaddr),
      .s_axil_awprot (s_axil_awprot),
      .s_axil_wvalid (s_axil_wvalid),
      .s_axil_wready (s_axil_wready),
      .s_axil_wdata  (s_axil_wdata),
      .s_axil_wstrb  (s_axil_wstrb),
      .s_axil_bvalid (s_axil_bvalid),
      .s_axil_bready (s_axil_bready),
      .s_axil_bresp  (s_axil_bresp),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_araddr (s_axil_araddr),
      .s_axil_arprot (s_axil_arprot),
      .s_axil_rvalid (s_axil_rvalid),
      .s_axil_rready (s_axil_rready),
      .s_axil_rdata  (s_axil_rdata),
      .s_axil_rresp  (s_axil_rresp),
      .m_axi_awvalid (m_axi_awvalid),
      .m_axi_awready (m_axi_awready),
      .m_axi_awid    (m_axi_awid),
      .m_axi_awaddr  (m_axi_awaddr),
      .m_axi_awlen   (m_axi_awlen),
      .m_axi_awsize  (m_axi_awsize),
      .m_axi_awburst (m_axi_awburst),
      .m_axi_awlock  (m_axi_awlock),
      .m_axi_awcache (m_axi_awcache),
      .m_axi_awprot  (m_axi_awprot),
      .m_axi_wvalid  (m_axi_wvalid),
      .m_axi_wready  (m_axi_wready),
      .m_axi_wdata   (m_axi_wdata),
      .m_axi_wstrb   (m_axi_wstrb),
      .m_axi_wlast   (m_axi_wlast),
      .m_axi_bvalid  (m_axi_bvalid),
      .m_axi_bready  (m_axi_bready),
      .m_axi_bid     (m_axi_bid),
      .m_axi_bresp   (m_axi_bresp),
      .m_axi_arvalid (m_axi_arvalid),
      .m_axi_arready (m_axi_arready),
      .m_axi_arid    (m_axi_arid),
      .m_axi_araddr  (m_axi_araddr),
      .m_axi_arlen   (m_axi_arlen),
      .m_axi_arsize  (m_axi_arsize),
      .m_axi_arburst (m_axi_arburst),
      .m_axi_arlock  (m_axi_arlock),
      .m_axi_arcache (m_axi_arcache),
      .m_axi_arprot  (m_axi_arprot),
      .m_axi_rvalid  (m_axi_rvalid),
      .m_axi_rready  (m_axi_rready),
      .m_axi_rid     (m_axi_rid),
      .m_axi_rdata   (m_axi_rdata),
      .m_axi_rresp   (m_axi_rresp),
      .m_axi_rlast   (m_axi_rlast),
      .irq           (irq),
      .job           (job),
      .rec           (rec),
      .cap           (cap),
      .chip_wr       (chip_wr)
  );

endmodule
