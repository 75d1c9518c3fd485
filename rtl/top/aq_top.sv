// =============================================================================
// aq_top.sv  Acquisition engine top level with flat ports
// =============================================================================

module aq_top
  import aq_pkg::*;
#(
    parameter bit WIDEBAND = 1'b0
) (
    // clocks and resets
    input logic clk,
    input logic rst_n,
    input logic fe_clk,
    input logic fe_rst_n,

    // front-end samples
    input logic       fe_valid,
    input logic [7:0] fe_data,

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

    // interrupt
    output logic irq
);

  // ---------------------------------------------------------------------------
  // Build figures
  // ---------------------------------------------------------------------------
  localparam int N1 = n1_of(WIDEBAND);
  localparam int POINTS = points_of(N1, R5_DIGITS_FULL);
  localparam int LANE_INDEX_W = $clog2(POINTS / LANES);

  // ---------------------------------------------------------------------------
  // Unit interfaces
  // ---------------------------------------------------------------------------
  aq_xform_ctl_if xform_ctl ();
  aq_lane_if #(.INDEX_W(LANE_INDEX_W)) xform_in ();
  aq_lane_if #(.INDEX_W(LANE_INDEX_W)) xform_out ();
  aq_lane_if #(.INDEX_W(LANE_INDEX_W)) replica_lane ();
  aq_lane_if #(.INDEX_W(LANE_INDEX_W)) store_lane ();
  aq_snap_rd_if snap_rd ();
  aq_chip_wr_if chip_wr ();
  aq_capture_ctl_if capture_ctl ();
  aq_epoch_if epoch ();
  aq_replica_cmd_if replica_cmd ();
  aq_store_cmd_if store_cmd ();
  aq_detect_ctl_if detect_ctl ();
  aq_job_if job ();
  aq_record_if record ();

  xform_kind_e source_kind;

  // ---------------------------------------------------------------------------
  // Host
  // ---------------------------------------------------------------------------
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
      .rec           (record),
      .cap           (capture_ctl),
      .chip_wr       (chip_wr)
  );

  // ---------------------------------------------------------------------------
  // Capture
  // ---------------------------------------------------------------------------
  aq_capture #(
      .WIDEBAND(WIDEBAND)
  ) u_capture (
      .clk     (clk),
      .rst_n   (rst_n),
      .fe_clk  (fe_clk),
      .fe_rst_n(fe_rst_n),
      .fe_valid(fe_valid),
      .fe_data (fe_data),
      .ctl     (capture_ctl),
      .epoch   (epoch),
      .snap    (snap_rd)
  );

  // ---------------------------------------------------------------------------
  // Sequencer
  // ---------------------------------------------------------------------------
  aq_sequencer #(
      .WIDEBAND(WIDEBAND)
  ) u_sequencer (
      .clk        (clk),
      .rst_n      (rst_n),
      .job        (job),
      .rec        (record),
      .epoch      (epoch),
      .xf         (xform_ctl),
      .replica    (replica_cmd),
      .store      (store_cmd),
      .detect     (detect_ctl),
      .source_kind(source_kind)
  );

  // ---------------------------------------------------------------------------
  // Replica
  // ---------------------------------------------------------------------------
  aq_replica #(
      .WIDEBAND(WIDEBAND)
  ) u_replica (
      .clk    (clk),
      .rst_n  (rst_n),
      .cmd    (replica_cmd),
      .snap   (snap_rd),
      .chip_wr(chip_wr),
      .lane   (replica_lane)
  );

  // ---------------------------------------------------------------------------
  // Transform
  // ---------------------------------------------------------------------------
  aq_lane_mux u_lane_mux (
      .source_kind (source_kind),
      .replica_lane(replica_lane),
      .store_lane  (store_lane),
      .xform_lane  (xform_in)
  );

  aq_transform #(
      .N1       (N1),
      .R5_DIGITS(R5_DIGITS_FULL)
  ) u_transform (
      .clk     (clk),
      .rst_n   (rst_n),
      .ctl     (xform_ctl),
      .in_lane (xform_in),
      .out_lane(xform_out)
  );

  // ---------------------------------------------------------------------------
  // Spectrum store
  // ---------------------------------------------------------------------------
  aq_spectrum_store #(
      .WIDEBAND(WIDEBAND)
  ) u_store (
      .clk    (clk),
      .rst_n  (rst_n),
      .cmd    (store_cmd),
      .xf     (xform_ctl),
      .wr_lane(xform_out),
      .rd_lane(store_lane)
  );

  // ---------------------------------------------------------------------------
  // Detect
  // ---------------------------------------------------------------------------
  aq_detect #(
      .WIDEBAND(WIDEBAND)
  ) u_detect (
      .clk  (clk),
      .rst_n(rst_n),
      .ctl  (detect_ctl),
      .xf   (xform_ctl),
      .lane (xform_out)
  );

endmodule
