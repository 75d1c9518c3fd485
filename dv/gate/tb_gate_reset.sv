// =============================================================================
// tb_gate_reset.sv  Reset from X of the synthesized aq_top
// =============================================================================

`timescale 1ps / 1ps

module tb_gate_reset;

  localparam int RESET_CYCLES = 16;
  localparam int FE_RESET_CYCLES = 4;
  localparam int IDLE_CYCLES = 64;
  localparam int CLK_HALF_PS = 833;
  localparam int FE_HALF_PS = 1083;

  // ---------------------------------------------------------------------------
  // Clocks and resets
  // ---------------------------------------------------------------------------
`include "aq_tb_clocks.svh"

  reg rst_n = 1'b0;
  reg fe_rst_n = 1'b0;

  // ---------------------------------------------------------------------------
  // Design under test, every input held at a known idle value
  // ---------------------------------------------------------------------------
  wire        s_axil_awready;
  wire        s_axil_wready;
  wire        s_axil_bvalid;
  wire [ 1:0] s_axil_bresp;
  wire        s_axil_arready;
  wire        s_axil_rvalid;
  wire [31:0] s_axil_rdata;
  wire [ 1:0] s_axil_rresp;
  wire        m_axi_awvalid;
  wire [ 3:0] m_axi_awid;
  wire [31:0] m_axi_awaddr;
  wire [ 7:0] m_axi_awlen;
  wire [ 2:0] m_axi_awsize;
  wire [ 1:0] m_axi_awburst;
  wire        m_axi_awlock;
  wire [ 3:0] m_axi_awcache;
  wire [ 2:0] m_axi_awprot;
  wire        m_axi_wvalid;
  wire [63:0] m_axi_wdata;
  wire [ 7:0] m_axi_wstrb;
  wire        m_axi_wlast;
  wire        m_axi_bready;
  wire        m_axi_arvalid;
  wire [ 3:0] m_axi_arid;
  wire [31:0] m_axi_araddr;
  wire [ 7:0] m_axi_arlen;
  wire [ 2:0] m_axi_arsize;
  wire [ 1:0] m_axi_arburst;
  wire        m_axi_arlock;
  wire [ 3:0] m_axi_arcache;
  wire [ 2:0] m_axi_arprot;
  wire        m_axi_rready;
  wire        irq;

  aq_top dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .fe_clk        (fe_clk),
      .fe_rst_n      (fe_rst_n),
      .fe_valid      (1'b0),
      .fe_data       (8'h00),
      .s_axil_awvalid(1'b0),
      .s_axil_awready(s_axil_awready),
      .s_axil_awaddr (12'h000),
      .s_axil_awprot (3'b000),
      .s_axil_wvalid (1'b0),
      .s_axil_wready (s_axil_wready),
      .s_axil_wdata  (32'h0000_0000),
      .s_axil_wstrb  (4'h0),
      .s_axil_bvalid (s_axil_bvalid),
      .s_axil_bready (1'b0),
      .s_axil_bresp  (s_axil_bresp),
      .s_axil_arvalid(1'b0),
      .s_axil_arready(s_axil_arready),
      .s_axil_araddr (12'h000),
      .s_axil_arprot (3'b000),
      .s_axil_rvalid (s_axil_rvalid),
      .s_axil_rready (1'b0),
      .s_axil_rdata  (s_axil_rdata),
      .s_axil_rresp  (s_axil_rresp),
      .m_axi_awvalid (m_axi_awvalid),
      .m_axi_awready (1'b0),
      .m_axi_awid    (m_axi_awid),
      .m_axi_awaddr  (m_axi_awaddr),
      .m_axi_awlen   (m_axi_awlen),
      .m_axi_awsize  (m_axi_awsize),
      .m_axi_awburst (m_axi_awburst),
      .m_axi_awlock  (m_axi_awlock),
      .m_axi_awcache (m_axi_awcache),
      .m_axi_awprot  (m_axi_awprot),
      .m_axi_wvalid  (m_axi_wvalid),
      .m_axi_wready  (1'b0),
      .m_axi_wdata   (m_axi_wdata),
      .m_axi_wstrb   (m_axi_wstrb),
      .m_axi_wlast   (m_axi_wlast),
      .m_axi_bvalid  (1'b0),
      .m_axi_bready  (m_axi_bready),
      .m_axi_bid     (4'h0),
      .m_axi_bresp   (2'b00),
      .m_axi_arvalid (m_axi_arvalid),
      .m_axi_arready (1'b0),
      .m_axi_arid    (m_axi_arid),
      .m_axi_araddr  (m_axi_araddr),
      .m_axi_arlen   (m_axi_arlen),
      .m_axi_arsize  (m_axi_arsize),
      .m_axi_arburst (m_axi_arburst),
      .m_axi_arlock  (m_axi_arlock),
      .m_axi_arcache (m_axi_arcache),
      .m_axi_arprot  (m_axi_arprot),
      .m_axi_rvalid  (1'b0),
      .m_axi_rready  (m_axi_rready),
      .m_axi_rid     (4'h0),
      .m_axi_rdata   (64'h0),
      .m_axi_rresp   (2'b00),
      .m_axi_rlast   (1'b0),
      .irq           (irq)
  );

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------
  integer errors = 0;
  integer checked = 0;

  // A value with any X or Z bit reduces to X
  task automatic check_known(input [8*96-1:0] name, input known, input [8*16-1:0] when);
    begin
      checked = checked + 1;
      if (known !== 1'b1) begin
        errors = errors + 1;
        if (errors <= 200) $display("X %0s %0s", when, name);
      end
    end
  endtask

`define AQ_KNOWN(name, value, when) check_known(name, ((^(value)) !== 1'bx), when)

  task automatic check_outputs(input [8*16-1:0] when);
    begin
      `AQ_KNOWN("s_axil_awready", s_axil_awready, when);
      `AQ_KNOWN("s_axil_wready", s_axil_wready, when);
      `AQ_KNOWN("s_axil_bvalid", s_axil_bvalid, when);
      `AQ_KNOWN("s_axil_bresp", s_axil_bresp, when);
      `AQ_KNOWN("s_axil_arready", s_axil_arready, when);
      `AQ_KNOWN("s_axil_rvalid", s_axil_rvalid, when);
      `AQ_KNOWN("s_axil_rdata", s_axil_rdata, when);
      `AQ_KNOWN("s_axil_rresp", s_axil_rresp, when);
      `AQ_KNOWN("m_axi_awvalid", m_axi_awvalid, when);
      `AQ_KNOWN("m_axi_awid", m_axi_awid, when);
      `AQ_KNOWN("m_axi_awaddr", m_axi_awaddr, when);
      `AQ_KNOWN("m_axi_awlen", m_axi_awlen, when);
      `AQ_KNOWN("m_axi_awsize", m_axi_awsize, when);
      `AQ_KNOWN("m_axi_awburst", m_axi_awburst, when);
      `AQ_KNOWN("m_axi_awlock", m_axi_awlock, when);
      `AQ_KNOWN("m_axi_awcache", m_axi_awcache, when);
      `AQ_KNOWN("m_axi_awprot", m_axi_awprot, when);
      `AQ_KNOWN("m_axi_wvalid", m_axi_wvalid, when);
      `AQ_KNOWN("m_axi_wdata", m_axi_wdata, when);
      `AQ_KNOWN("m_axi_wstrb", m_axi_wstrb, when);
      `AQ_KNOWN("m_axi_wlast", m_axi_wlast, when);
      `AQ_KNOWN("m_axi_bready", m_axi_bready, when);
      `AQ_KNOWN("m_axi_arvalid", m_axi_arvalid, when);
      `AQ_KNOWN("m_axi_arid", m_axi_arid, when);
      `AQ_KNOWN("m_axi_araddr", m_axi_araddr, when);
      `AQ_KNOWN("m_axi_arlen", m_axi_arlen, when);
      `AQ_KNOWN("m_axi_arsize", m_axi_arsize, when);
      `AQ_KNOWN("m_axi_arburst", m_axi_arburst, when);
      `AQ_KNOWN("m_axi_arlock", m_axi_arlock, when);
      `AQ_KNOWN("m_axi_arcache", m_axi_arcache, when);
      `AQ_KNOWN("m_axi_arprot", m_axi_arprot, when);
      `AQ_KNOWN("m_axi_rready", m_axi_rready, when);
      `AQ_KNOWN("irq", irq, when);
    end
  endtask

  // Register outputs found by name in the netlist, one AQ_KNOWN line each
  task automatic check_registers(input [8*16-1:0] when);
    begin
`include "gate_registers.svh"
    end
  endtask

  // ---------------------------------------------------------------------------
  // Run
  // ---------------------------------------------------------------------------
  integer cycle;

  initial begin
    repeat (FE_RESET_CYCLES) @(posedge fe_clk);
    fe_rst_n <= 1'b1;
  end

  initial begin
    repeat (RESET_CYCLES) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    while (!fe_rst_n) @(posedge clk);
    #1;
    check_outputs("release");
    check_registers("release");
    for (cycle = 0; cycle < IDLE_CYCLES; cycle = cycle + 1) begin
      @(posedge clk);
      #1;
      check_outputs("idle");
    end
    check_registers("idle");
    $display("GATE_RESET checked=%0d errors=%0d", checked, errors);
    $finish;
  end

endmodule
