// =============================================================================
// tb_top.sv  Self-checking top-level testbench of aq_top
// =============================================================================

// Testbench processes keep their own state in blocking assignments. Signals
// into the design are driven with nonblocking assignments.
/* verilator lint_off BLKSEQ */

// Testbench state carries declared start values, because every run begins
// with all variables randomized.
/* verilator lint_off PROCASSINIT */

module tb_top
  import aq_pkg::*;
  import aq_tb_pkg::*;
#(
    parameter bit WIDEBAND = 1'b0
);

  localparam int POINTS = WIDEBAND ? 20000 : 5000;
  localparam int INITIAL_RESET_CYCLES = 16;
  localparam int RESET_SETTLE_EDGES = 9;
  localparam int AXIL_TIMEOUT = 2000;
  localparam int POLL_GAP = 24;

  // irq may follow IRQ_STATUS and IRQ_ENABLE through a few registers
  localparam int IRQ_LATENCY = 16;
  localparam logic [1:0] OKAY = 2'b00;
  localparam logic [1:0] SLVERR = 2'b10;

  // ---------------------------------------------------------------------------
  // Clocks and resets
  // ---------------------------------------------------------------------------
  localparam int CLK_HALF_PS = 833;
  localparam int FE_HALF_PS = WIDEBAND ? 25000 : 100000;

`include "aq_tb_clocks.svh"

  logic rst_n;
  logic fe_rst_n;
  longint unsigned max_cycles;

  always @(posedge clk) cycle <= cycle + 1;

  // ---------------------------------------------------------------------------
  // Design under test
  // ---------------------------------------------------------------------------
  logic                   fe_valid;
  logic [            7:0] fe_data;

  logic                   drv_awvalid;
  logic                   drv_wvalid;
  logic                   drv_bready;
  logic                   drv_arvalid;
  logic                   drv_rready;
  logic [AXIL_ADDR_W-1:0] drv_awaddr;
  logic [AXIL_DATA_W-1:0] drv_wdata;
  logic [            3:0] drv_wstrb;
  logic [            2:0] drv_prot;
  logic [AXIL_ADDR_W-1:0] drv_araddr;

  logic                   s_axil_awvalid;
  logic                   s_axil_awready;
  logic [AXIL_ADDR_W-1:0] s_axil_awaddr;
  logic                   s_axil_wvalid;
  logic                   s_axil_wready;
  logic [AXIL_DATA_W-1:0] s_axil_wdata;
  logic                   s_axil_bvalid;
  logic                   s_axil_bready;
  logic [            1:0] s_axil_bresp;
  logic                   s_axil_arvalid;
  logic                   s_axil_arready;
  logic [AXIL_ADDR_W-1:0] s_axil_araddr;
  logic                   s_axil_rvalid;
  logic                   s_axil_rready;
  logic [AXIL_DATA_W-1:0] s_axil_rdata;
  logic [            1:0] s_axil_rresp;

  logic                   m_axi_awvalid;
  logic                   m_axi_awready;
  logic [   AXI_ID_W-1:0] m_axi_awid;
  logic [ AXI_ADDR_W-1:0] m_axi_awaddr;
  logic [            7:0] m_axi_awlen;
  logic [            2:0] m_axi_awsize;
  logic [            1:0] m_axi_awburst;
  logic                   m_axi_awlock;
  logic [            3:0] m_axi_awcache;
  logic [            2:0] m_axi_awprot;
  logic                   m_axi_wvalid;
  logic                   m_axi_wready;
  logic [ AXI_DATA_W-1:0] m_axi_wdata;
  logic [            7:0] m_axi_wstrb;
  logic                   m_axi_wlast;
  logic                   m_axi_bvalid;
  logic                   m_axi_bready;
  logic [   AXI_ID_W-1:0] m_axi_bid;
  logic [            1:0] m_axi_bresp;
  logic                   m_axi_arvalid;
  logic                   m_axi_arready;
  logic [   AXI_ID_W-1:0] m_axi_arid;
  logic [ AXI_ADDR_W-1:0] m_axi_araddr;
  logic [            7:0] m_axi_arlen;
  logic [            2:0] m_axi_arsize;
  logic [            1:0] m_axi_arburst;
  logic                   m_axi_arlock;
  logic [            3:0] m_axi_arcache;
  logic [            2:0] m_axi_arprot;
  logic                   m_axi_rvalid;
  logic                   m_axi_rready;
  logic [   AXI_ID_W-1:0] m_axi_rid;
  logic [ AXI_DATA_W-1:0] m_axi_rdata;
  logic [            1:0] m_axi_rresp;
  logic                   m_axi_rlast;

  logic                   irq;

  // The register port's manager resets with rst_n, so its VALIDs drop at once
  assign s_axil_awvalid = drv_awvalid && rst_n;
  assign s_axil_awaddr  = drv_awaddr;
  assign s_axil_wvalid  = drv_wvalid && rst_n;
  assign s_axil_wdata   = drv_wdata;
  assign s_axil_bready  = drv_bready && rst_n;
  assign s_axil_arvalid = drv_arvalid && rst_n;
  assign s_axil_araddr  = drv_araddr;
  assign s_axil_rready  = drv_rready && rst_n;

  // A synthesized netlist has its build fixed and no parameters left
`ifdef AQ_GATE
  aq_top dut (
`else
  aq_top #(
      .WIDEBAND(WIDEBAND)
  ) dut (
`endif
      .clk           (clk),
      .rst_n         (rst_n),
      .fe_clk        (fe_clk),
      .fe_rst_n      (fe_rst_n),
      .fe_valid      (fe_valid),
      .fe_data       (fe_data),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_awaddr (s_axil_awaddr),
      .s_axil_awprot (drv_prot),
      .s_axil_wvalid (s_axil_wvalid),
      .s_axil_wready (s_axil_wready),
      .s_axil_wdata  (s_axil_wdata),
      .s_axil_wstrb  (drv_wstrb),
      .s_axil_bvalid (s_axil_bvalid),
      .s_axil_bready (s_axil_bready),
      .s_axil_bresp  (s_axil_bresp),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_araddr (s_axil_araddr),
      .s_axil_arprot (drv_prot),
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
      .irq           (irq)
  );

  // ---------------------------------------------------------------------------
  // System memory and front end
  // ---------------------------------------------------------------------------
  aq_tb_axi_mem memory_model (
      .clk    (clk),
      .rst_n  (rst_n),
      .arvalid(m_axi_arvalid),
      .arready(m_axi_arready),
      .arid   (m_axi_arid),
      .araddr (m_axi_araddr),
      .arlen  (m_axi_arlen),
      .arsize (m_axi_arsize),
      .arburst(m_axi_arburst),
      .arlock (m_axi_arlock),
      .arcache(m_axi_arcache),
      .arprot (m_axi_arprot),
      .rvalid (m_axi_rvalid),
      .rready (m_axi_rready),
      .rid    (m_axi_rid),
      .rdata  (m_axi_rdata),
      .rresp  (m_axi_rresp),
      .rlast  (m_axi_rlast),
      .awvalid(m_axi_awvalid),
      .awready(m_axi_awready),
      .awid   (m_axi_awid),
      .awaddr (m_axi_awaddr),
      .awlen  (m_axi_awlen),
      .awsize (m_axi_awsize),
      .awburst(m_axi_awburst),
      .awlock (m_axi_awlock),
      .awcache(m_axi_awcache),
      .awprot (m_axi_awprot),
      .wvalid (m_axi_wvalid),
      .wready (m_axi_wready),
      .wdata  (m_axi_wdata),
      .wstrb  (m_axi_wstrb),
      .wlast  (m_axi_wlast),
      .bvalid (m_axi_bvalid),
      .bready (m_axi_bready),
      .bid    (m_axi_bid),
      .bresp  (m_axi_bresp)
  );

  aq_tb_frontend front_end (
      .fe_clk  (fe_clk),
      .fe_rst_n(fe_rst_n),
      .fe_valid(fe_valid),
      .fe_data (fe_data)
  );

  // ---------------------------------------------------------------------------
  // Watchers
  // ---------------------------------------------------------------------------
  logic irq_seen = 1'b0;
  int unsigned reset_edges = 0;
  int unsigned axil_writes_open = 0;
  int unsigned axil_reads_open = 0;
  logic b_waiting = 1'b0;
  logic [1:0] b_resp_held;
  logic r_waiting = 1'b0;
  logic [31:0] r_data_held;
  logic [1:0] r_resp_held;
  bit finished = 1'b0;

  always @(posedge clk) begin
    if (irq !== irq_seen) begin
      $fwrite(log_fd, "IRQ %0d %0d\n", cycle, irq);
      irq_seen <= irq;
    end
    if (!finished && max_cycles != 0 && cycle >= max_cycles) begin
      fail($sformatf("WATCHDOG: no end after %0d cycles", cycle));
      $display("TB_DONE errors=%0d cycles=%0d watchdog=1", errors, cycle);
      $fclose(log_fd);
      $finish;
    end
  end

  // Register port rules seen from the manager side
  always @(posedge clk) begin
    if (!rst_n) begin
      reset_edges++;
      if (reset_edges > 1 && (s_axil_bvalid || s_axil_rvalid))
        fail("register port response VALID high during reset");
      axil_writes_open = 0;
      axil_reads_open = 0;
      b_waiting = 1'b0;
      r_waiting = 1'b0;
    end else begin
      reset_edges = 0;
      if (b_waiting && (!s_axil_bvalid || s_axil_bresp != b_resp_held))
        fail("register BVALID dropped or BRESP changed before BREADY");
      if (r_waiting && (!s_axil_rvalid || s_axil_rdata != r_data_held
                        || s_axil_rresp != r_resp_held))
        fail("register RVALID dropped or RDATA changed before RREADY");
      b_waiting   = s_axil_bvalid && !s_axil_bready;
      b_resp_held = s_axil_bresp;
      r_waiting   = s_axil_rvalid && !s_axil_rready;
      r_data_held = s_axil_rdata;
      r_resp_held = s_axil_rresp;
      if (s_axil_wvalid && s_axil_wready) axil_writes_open++;
      if (s_axil_arvalid && s_axil_arready) axil_reads_open++;
      if (s_axil_bvalid && axil_writes_open == 0) fail("register BVALID with no write open");
      if (s_axil_rvalid && axil_reads_open == 0) fail("register RVALID with no read open");
      if (s_axil_bvalid && s_axil_bready && axil_writes_open > 0) axil_writes_open--;
      if (s_axil_rvalid && s_axil_rready && axil_reads_open > 0) axil_reads_open--;
    end
  end

  int cmd_fd = 0;
  bit stop_run = 1'b0;

  // ---------------------------------------------------------------------------
  // Resets
  // ---------------------------------------------------------------------------
  task automatic engine_reset(input int unsigned length);
    rst_n <= 1'b0;
    note($sformatf("RST %0d 0", cycle));
    repeat (length) @(posedge clk);
    rst_n <= 1'b1;
    note($sformatf("RST %0d 1", cycle));
    @(posedge clk);
  endtask

  // Reset in the middle of a burst, while the command thread carries on
  bit burst_write;
  int unsigned burst_beat;
  int unsigned burst_reset_length;
  longint unsigned burst_deadline;

  task automatic reset_in_burst();
    bit found;
    found = 1'b0;
    while (!found) begin
      @(posedge clk);
      found = burst_write ? (write_active && write_beat >= burst_beat)
                          : (read_active && read_beat >= burst_beat);
      if (!found && cycle > burst_deadline) begin
        fail("no burst in flight to reset into");
        break;
      end
    end
    $fwrite(log_fd, "RSTBEAT %0d %0d %0d\n", cycle, burst_write,
            burst_write ? write_beat : read_beat);
    engine_reset(burst_reset_length);
  endtask

  // ---------------------------------------------------------------------------
  // Register driver
  // ---------------------------------------------------------------------------
  // Clocks a write may wait for AWREADY and WREADY, set by WRTIMED to what is
  // left of its own limit
  int unsigned write_accept_limit = AXIL_TIMEOUT;

  // Simulation time of the clk edge that accepted the latest write
  longint unsigned write_accept_time = 0;

  task automatic axil_write(input logic [AXIL_ADDR_W-1:0] addr, input logic [31:0] data,
                            input bit skew, output logic [1:0] resp, output bit aborted,
                            output longint unsigned done_cycle);
    int unsigned aw_delay;
    int unsigned w_delay;
    int unsigned b_delay;
    int unsigned count;
    bit aw_done;
    bit w_done;
    aw_delay = skew ? pick(0, 2) : 0;
    w_delay = skew ? pick(0, 2) : 0;
    b_delay = skew ? pick(0, 3) : 0;
    aborted = 1'b0;
    aw_done = 1'b0;
    w_done = 1'b0;
    resp = 2'bxx;
    done_cycle = 0;
    drv_awaddr <= addr;
    drv_wdata  <= data;

    // Strobes and protection are ignored by the register port, so vary them
    drv_wstrb  <= 4'($urandom);
    drv_prot   <= 3'($urandom);

    count = 0;
    while (!(aw_done && w_done)) begin
      drv_awvalid <= !aw_done && count >= aw_delay;
      drv_wvalid  <= !w_done && count >= w_delay;
      @(posedge clk);
      if (!rst_n) begin
        aborted = 1'b1;
        break;
      end
      if (s_axil_awvalid && s_axil_awready) aw_done = 1'b1;
      if (s_axil_wvalid && s_axil_wready) w_done = 1'b1;
      count++;
      if (count > write_accept_limit) begin
        fail($sformatf("register write to %03x not accepted", addr));
        aborted  = 1'b1;
        stop_run = 1'b1;
        break;
      end
    end
    done_cycle = cycle;
    write_accept_time = $time;
    drv_awvalid <= 1'b0;
    drv_wvalid  <= 1'b0;

    count = 0;
    while (!aborted) begin
      drv_bready <= count >= b_delay;
      @(posedge clk);
      if (!rst_n) begin
        aborted = 1'b1;
        break;
      end
      if (s_axil_bvalid && s_axil_bready) begin
        resp = s_axil_bresp;
        break;
      end
      count++;
      if (count > AXIL_TIMEOUT) begin
        fail($sformatf("register write to %03x got no response", addr));
        aborted  = 1'b1;
        stop_run = 1'b1;
      end
    end
    drv_bready <= 1'b0;
  endtask

  task automatic axil_read(input logic [AXIL_ADDR_W-1:0] addr, input bit skew,
                           output logic [31:0] data, output logic [1:0] resp, output bit aborted,
                           output longint unsigned done_cycle);
    int unsigned ar_delay;
    int unsigned r_delay;
    int unsigned count;
    ar_delay = skew ? pick(0, 2) : 0;
    r_delay = skew ? pick(0, 3) : 0;
    aborted = 1'b0;
    data = 'x;
    resp = 2'bxx;
    done_cycle = 0;
    drv_araddr <= addr;

    count = 0;
    forever begin
      drv_arvalid <= count >= ar_delay;
      @(posedge clk);
      if (!rst_n) begin
        aborted = 1'b1;
        break;
      end
      if (s_axil_arvalid && s_axil_arready) break;
      count++;
      if (count > AXIL_TIMEOUT) begin
        fail($sformatf("register read of %03x not accepted", addr));
        aborted  = 1'b1;
        stop_run = 1'b1;
        break;
      end
    end
    done_cycle = cycle;
    drv_arvalid <= 1'b0;

    count = 0;
    while (!aborted) begin
      drv_rready <= count >= r_delay;
      @(posedge clk);
      if (!rst_n) begin
        aborted = 1'b1;
        break;
      end
      if (s_axil_rvalid && s_axil_rready) begin
        data = s_axil_rdata;
        resp = s_axil_rresp;
        break;
      end
      count++;
      if (count > AXIL_TIMEOUT) begin
        fail($sformatf("register read of %03x got no data", addr));
        aborted  = 1'b1;
        stop_run = 1'b1;
      end
    end
    drv_rready <= 1'b0;
  endtask

  // ---------------------------------------------------------------------------
  // Samples after a timed write
  // ---------------------------------------------------------------------------
  localparam int PROBE_DELAY = 4;

  typedef struct {
    longint unsigned at;
    longint unsigned cycle;
    logic valid;
    int file;
    longint index;
  } fe_edge_t;

  // Rising edges of fe_clk while a timed write is open, with the sample on the
  // pins. The attempt that gets OKAY is known only at its response, after the
  // edges counted from its acceptance may have passed.
  fe_edge_t timed_edges[$];
  bit timed_edges_open = 1'b0;

  always @(posedge fe_clk) begin
    if (timed_edges_open)
      timed_edges.push_back('{$time, cycle, fe_valid, front_end.presented_file,
                            front_end.presented_index});
  end

  // Logs the sample at the given rising edge of fe_clk after the clk edge that
  // follows the accepting one. An fe_clk edge at the very time of that clk
  // edge is not after it.
  task automatic sample_after_accept(input longint unsigned accept_cycle,
                                     input longint unsigned accept_time, input int unsigned edges);
    longint unsigned after;
    int unsigned seen;
    int found;
    after = accept_time + 2 * longint'(clk_half_ps);
    found = -1;
    while (found < 0) begin
      seen = 0;
      foreach (timed_edges[k]) begin
        if (timed_edges[k].at > after) seen++;
        if (seen == edges) begin
          found = k;
          break;
        end
      end
      if (found < 0) @(negedge fe_clk);
    end
    $fwrite(log_fd, "FEEDGE %0d %0d %0d %0d %0d %0d\n", accept_cycle, timed_edges[found].cycle,
            edges, timed_edges[found].valid, timed_edges[found].file, timed_edges[found].index);
  endtask

  // ---------------------------------------------------------------------------
  // Command file
  // ---------------------------------------------------------------------------
  function automatic logic [63:0] argument(input string op);
    logic [63:0] value;
    if ($fscanf(cmd_fd, "%h", value) != 1) begin
      fail($sformatf("command %s is missing an argument", op));
      stop_run = 1'b1;
      value = '0;
    end
    return value;
  endfunction

  task automatic load_memory(input string path);
    int fd;
    logic [31:0] addr;
    logic [63:0] data;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      fail($sformatf("cannot open %s", path));
      return;
    end
    while ($fscanf(fd, "%h %h", addr, data) == 2) memory[longint'(addr)>>3] = data;
    $fclose(fd);
  endtask

  // Register helpers ignore the handshake cycle that the driver reports
  /* verilator lint_off UNUSEDSIGNAL */
  task automatic write_register(input logic [11:0] addr, input logic [31:0] data,
                                input logic [1:0] expect_resp);
    logic [1:0] resp;
    bit aborted;
    longint unsigned done_cycle;
    axil_write(addr, data, 1'b1, resp, aborted, done_cycle);

    // A reset or a time-out leaves a checked access with nothing to compare
    if (aborted)
      fail($sformatf("write %03x <- %08x cut short, response not checked", addr, data));
    else if (resp != expect_resp)
      fail($sformatf("write %03x <- %08x response %0d, expected %0d", addr, data, resp, expect_resp
           ));
  endtask

  task automatic read_register(input logic [11:0] addr, input logic [31:0] expect_data,
                               input logic [31:0] mask, input logic [1:0] expect_resp);
    logic [31:0] data;
    logic [1:0] resp;
    bit aborted;
    longint unsigned done_cycle;
    axil_read(addr, 1'b1, data, resp, aborted, done_cycle);
    if (aborted) begin
      fail($sformatf("read %03x cut short, data not checked", addr));
      return;
    end
    if (resp != expect_resp)
      fail($sformatf("read %03x response %0d, expected %0d", addr, resp, expect_resp));
    if ((data & mask) != (expect_data & mask))
      fail($sformatf(
           "read %03x = %08x, expected %08x under mask %08x", addr, data, expect_data, mask));
  endtask

  // Arguments are read as 64-bit words and each command uses the bits it needs
  task automatic run_commands();
    string op;
    logic [63:0] a;
    logic [63:0] b;
    logic [63:0] c;
    logic [63:0] d;
    logic [63:0] e;
    logic [63:0] f;
    int unsigned xf_mark;
    int unsigned xf_done_mark;
    xf_mark = 0;
    xf_done_mark = 0;
    stop_run = 1'b0;

    while (!stop_run) begin
      if ($fscanf(cmd_fd, "%s", op) != 1) begin
        fail("command file ends without END");
        break;
      end
      note($sformatf("C %0d %s", cycle, op));
      case (op)

        // Registers
        "WR": begin
          a = argument(op);
          b = argument(op);
          write_register(a[11:0], b[31:0], OKAY);
        end
        "WRR": begin
          a = argument(op);
          b = argument(op);
          c = argument(op);
          write_register(a[11:0], b[31:0], c[1:0]);
        end
        // Write of any response, logged with its issue, acceptance and response clocks
        "WRLOG": begin
          logic [1:0] resp;
          bit aborted;
          longint unsigned issue_cycle;
          longint unsigned accept_cycle;
          a = argument(op);
          b = argument(op);
          issue_cycle = cycle;
          axil_write(a[11:0], b[31:0], 1'b1, resp, aborted, accept_cycle);
          if (aborted) fail($sformatf("logged write %03x <- %08x cut short", a[11:0], b[31:0]));
          $fwrite(log_fd, "WRLOG %0d %0d %0d %03x %08x %0d\n", issue_cycle, accept_cycle, cycle,
                  a[11:0], b[31:0], aborted ? 4 : resp);
        end
        "RD": begin
          a = argument(op);
          b = argument(op);
          c = argument(op);
          read_register(a[11:0], b[31:0], c[31:0], OKAY);
        end
        "RDR": begin
          a = argument(op);
          b = argument(op);
          c = argument(op);
          d = argument(op);
          read_register(a[11:0], b[31:0], c[31:0], d[1:0]);
        end
        "RDL": begin
          logic [31:0] data;
          logic [1:0] resp;
          bit aborted;
          longint unsigned done_cycle;
          a = argument(op);
          axil_read(a[11:0], 1'b1, data, resp, aborted, done_cycle);
          $fwrite(log_fd, "RDL %0d %03x %08x %0d %0d\n", cycle, a[11:0], data, resp, aborted);
        end
        "POLL": begin
          logic [31:0] data;
          logic [1:0] resp;
          bit aborted;
          longint unsigned done_cycle;
          longint unsigned deadline;
          a = argument(op);
          b = argument(op);
          c = argument(op);
          d = argument(op);
          deadline = cycle + d;
          forever begin
            axil_read(a[11:0], 1'b0, data, resp, aborted, done_cycle);
            if (!aborted && resp == OKAY && (data & c[31:0]) == (b[31:0] & c[31:0])) break;
            if (stop_run) break;
            if (cycle > deadline) begin
              fail(
                  $sformatf(
                  "POLL %03x for %08x under %08x timed out at %08x", a[11:0], b[31:0], c[31:0], data
                  ));
              stop_run = 1'b1;
              break;
            end
            repeat (POLL_GAP) @(posedge clk);
          end
          $fwrite(log_fd, "POLLED %0d %03x %08x\n", cycle, a[11:0], data);
        end
        "WRRD": begin
          logic [1:0] write_resp;
          logic [1:0] read_resp;
          logic [31:0] data;
          bit write_aborted;
          bit read_aborted;
          longint unsigned write_cycle;
          longint unsigned read_cycle;
          a = argument(op);
          b = argument(op);
          c = argument(op);
          d = argument(op);
          fork
            axil_write(a[11:0], b[31:0], 1'b0, write_resp, write_aborted, write_cycle);
            axil_read(a[11:0], 1'b0, data, read_resp, read_aborted, read_cycle);
          join
          if (write_aborted || read_aborted) fail("concurrent access cut short");
          else if (write_resp != OKAY || read_resp != OKAY)
            fail($sformatf(
                 "concurrent access to %03x responses %0d and %0d", a[11:0], write_resp, read_resp
                 ));
          else if (read_cycle >= write_cycle && (data & d[31:0]) != (c[31:0] & d[31:0]))
            fail($sformatf(
                 "read of %03x in the write's clock or later returned %08x, not %08x",
                 a[11:0],
                 data,
                 c[31:0]
                 ));
          $fwrite(log_fd, "WRRD %0d %03x %0d %0d %08x\n", cycle, a[11:0], write_cycle, read_cycle,
                  data);
        end

        // Poll with no gap between reads, so a change is timed to the length of
        // one read. A time-out fails and lets the run go on.
        "POLLNOW": begin
          logic [31:0] data;
          logic [1:0] resp;
          bit aborted;
          bit matched;
          int unsigned reads;
          longint unsigned accept_cycle;
          longint unsigned previous_cycle;
          longint unsigned deadline;
          a = argument(op);
          b = argument(op);
          c = argument(op);
          d = argument(op);
          deadline = cycle + d;
          previous_cycle = cycle;
          matched = 1'b0;
          reads = 0;
          forever begin
            axil_read(a[11:0], 1'b0, data, resp, aborted, accept_cycle);
            reads++;
            if (!aborted && resp == OKAY && (data & c[31:0]) == (b[31:0] & c[31:0])) begin
              matched = 1'b1;
              break;
            end
            if (stop_run || aborted) break;
            if (cycle > deadline) begin
              fail($sformatf(
                   "POLLNOW %03x for %08x under %08x timed out at %08x", a[11:0], b[31:0],
                   c[31:0], data));
              break;
            end
            previous_cycle = accept_cycle;
          end
          $fwrite(log_fd, "POLLNOW %0d %0d %0d %03x %08x %0d %0d\n", previous_cycle, accept_cycle,
                  cycle, a[11:0], data, matched, reads);
        end

        // Write that the register port may refuse, written again after every
        // SLVERR until it gets OKAY within the clock limit. Each attempt logs
        // its issue, acceptance (the later of the AW and W handshakes) and
        // response clocks. FEEDGE gives the sample at the given rising edge of
        // fe_clk after the clk edge that follows the acceptance of the OKAY
        // attempt. A probe read of another register is offered a few clocks
        // after the first attempt, unless its address is above 12 bits.
        "WRTIMED": begin
          logic [1:0] write_resp;
          logic [1:0] read_resp;
          logic [31:0] data;
          bit write_aborted;
          bit read_aborted;
          bit accepted;
          int unsigned refused;
          longint unsigned issue_cycle;
          longint unsigned deadline;
          longint unsigned write_cycle;
          longint unsigned accept_time;
          longint unsigned read_offered;
          longint unsigned read_cycle;
          longint unsigned read_done;
          a = argument(op);
          b = argument(op);
          c = argument(op);
          d = argument(op);
          e = argument(op);
          issue_cycle = cycle;
          deadline = cycle + c;
          write_resp = 2'bxx;
          write_aborted = 1'b0;
          write_cycle = 0;
          accept_time = 0;
          accepted = 1'b0;
          refused = 0;
          read_offered = 0;
          read_cycle = 0;
          read_done = 0;
          data = '0;
          read_resp = OKAY;
          read_aborted = 1'b0;
          timed_edges.delete();
          timed_edges_open = 1'b1;
          fork
            begin
              forever begin
                longint unsigned try_issue;
                longint unsigned try_accept;
                try_issue = cycle;
                write_accept_limit = deadline > cycle ? 32'(deadline - cycle) : 1;
                axil_write(a[11:0], b[31:0], 1'b1, write_resp, write_aborted, try_accept);
                if (write_aborted) break;
                $fwrite(log_fd, "WRTRY %0d %0d %0d %0d\n", try_issue, try_accept, cycle,
                        write_resp);
                if (write_resp == OKAY) begin
                  accepted = 1'b1;
                  write_cycle = try_accept;
                  accept_time = write_accept_time;
                  break;
                end
                if (write_resp != SLVERR) break;
                refused++;
                if (cycle >= deadline) break;
              end
            end
            if (e <= 64'hFFF) begin
              repeat (PROBE_DELAY) @(posedge clk);
              read_offered = cycle;
              axil_read(e[11:0], 1'b0, data, read_resp, read_aborted, read_cycle);
              read_done = cycle;
            end
          join
          write_accept_limit = AXIL_TIMEOUT;
          if (write_aborted) fail($sformatf("timed write %03x <- %08x cut short", a[11:0], b[31:0]));
          else if (!accepted)
            fail($sformatf(
                 "timed write %03x <- %08x not answered OKAY in %0d clocks (%0d refused, then %0d)",
                 a[11:0],
                 b[31:0],
                 c,
                 refused,
                 write_resp
                 ));
          if (read_aborted || read_resp != OKAY)
            fail($sformatf("probe read of %03x beside a timed write cut short or not OKAY",
                           e[11:0]));
          if (accepted) sample_after_accept(write_cycle, accept_time, 32'(d));
          timed_edges_open = 1'b0;
          timed_edges.delete();
          $fwrite(log_fd, "WRTIMED %0d %0d %03x %08x %0d %0d %0d %0d %0d %08x\n", issue_cycle,
                  write_cycle, a[11:0], b[31:0], accepted, read_offered, read_cycle, read_done,
                  e <= 64'hFFF, data);
        end

        // Time and interrupt
        "WAIT": begin
          a = argument(op);
          repeat (32'(a)) @(posedge clk);
        end
        "WAITIRQ": begin
          longint unsigned deadline;
          a = argument(op);
          deadline = cycle + a;
          while (irq !== 1'b1) begin
            @(posedge clk);
            if (cycle > deadline) begin
              fail("interrupt did not rise");
              stop_run = 1'b1;
              break;
            end
          end
        end
        "IRQ": begin
          int unsigned waited;
          a = argument(op);
          waited = 0;
          while (irq !== a[0] && waited < IRQ_LATENCY) begin
            @(posedge clk);
            waited++;
          end
          if (irq !== a[0]) fail($sformatf("irq %0d, expected %0d", irq, a[0]));
        end
        "MARK": begin
          a = argument(op);
          $fwrite(log_fd, "MARK %0d %0d\n", a, cycle);
        end

        // Memory model
        "MEMW": begin
          a = argument(op);
          b = argument(op);
          memory[longint'(a[31:3])] = b;
        end
        "BP": begin
          bp_ar = 32'(argument(op));
          bp_r  = 32'(argument(op));
          bp_aw = 32'(argument(op));
          bp_w  = 32'(argument(op));
          bp_b  = 32'(argument(op));
        end
        "LAT": begin
          read_latency_min  = 32'(argument(op));
          read_latency_max  = 32'(argument(op));
          write_latency_min = 32'(argument(op));
          write_latency_max = 32'(argument(op));
        end
        "ERR": begin
          a = argument(op);
          b = argument(op);
          c = argument(op);
          d = argument(op);
          e = argument(op);
          f = argument(op);
          error_ranges[a[2:0]].active = 1'b1;
          error_ranges[a[2:0]].low = b[31:0];
          error_ranges[a[2:0]].high = c[31:0];
          error_ranges[a[2:0]].write = d[0];
          error_ranges[a[2:0]].resp = e[1:0];
          error_ranges[a[2:0]].count = int'(f[31:0]);
        end
        "DESCAREA": begin
          desc_low  = 32'(argument(op));
          desc_high = 32'(argument(op));
        end
        "WATCH": begin
          watch_low  = 32'(argument(op));
          watch_high = 32'(argument(op));
          watch_hits = 0;
        end
        "WAITAW": begin
          longint unsigned deadline;
          a = argument(op);
          b = argument(op);
          deadline = cycle + b;
          while (watch_hits < 32'(a)) begin
            @(posedge clk);
            if (cycle > deadline) begin
              fail("watched write address not reached");
              stop_run = 1'b1;
              break;
            end
          end
        end

        // Front end
        "FEPLAY": begin
          fe_action_t action;
          action.kind  = FE_PLAY;
          action.file  = int'(argument(op));
          action.first = longint'(argument(op));
          action.count = longint'(argument(op));
          action.gap   = 32'(argument(op));
          action.junk  = 1'b0;
          action.release_junk = 1'b0;
          fe_actions.push_back(action);
          fe_busy = 1'b1;
        end
        "FERST": begin
          fe_action_t action;
          action.kind  = FE_RESET;
          action.file  = 0;
          action.first = -1;
          action.count = longint'(argument(op));
          b = argument(op);
          action.junk  = b != 0;
          action.release_junk = b == 2;
          action.gap   = 0;
          fe_actions.push_back(action);
          fe_busy = 1'b1;
        end

        // Reset, naming the sample that the front end must present at the first taken edge
        "FERSTFIRST": begin
          fe_action_t action;
          action.kind  = FE_RESET;
          action.count = longint'(argument(op));
          b = argument(op);
          action.junk  = b != 0;
          action.release_junk = b == 2;
          action.file  = int'(argument(op));
          action.first = longint'(argument(op));
          action.gap   = 0;
          fe_actions.push_back(action);
          fe_busy = 1'b1;
        end
        "FEWAIT": begin
          longint unsigned deadline;
          a = argument(op);
          deadline = cycle + a;
          while (fe_busy) begin
            @(posedge clk);
            if (cycle > deadline) begin
              fail("front end did not finish its samples");
              stop_run = 1'b1;
              break;
            end
          end
          $fwrite(log_fd, "FESENT %0d %0d\n", cycle, fe_sent);
        end

        // Engine reset
        "RSTBEAT": begin
          burst_write = argument(op) != 0;
          burst_beat = 32'(argument(op));
          burst_reset_length = 32'(argument(op));
          burst_deadline = cycle + argument(op);
          fork
            reset_in_burst();
          join_none
        end
        // Engine reset that ends with a register read and write already valid,
        // so both reach the engine in the first clock after rst_n rises
        "RSTREQ": begin
          logic [31:0] data;
          logic [1:0] read_resp;
          logic [1:0] write_resp;
          bit read_aborted;
          bit write_aborted;
          longint unsigned read_cycle;
          longint unsigned write_cycle;
          a = argument(op);
          b = argument(op);
          c = argument(op);
          d = argument(op);
          e = argument(op);
          f = argument(op);
          rst_n <= 1'b0;
          note($sformatf("RST %0d 0", cycle));
          repeat (32'(a)) @(posedge clk);
          drv_araddr  <= b[11:0];
          drv_arvalid <= 1'b1;
          drv_awaddr  <= e[11:0];
          drv_wdata   <= f[31:0];
          drv_awvalid <= 1'b1;
          drv_wvalid  <= 1'b1;
          rst_n <= 1'b1;
          note($sformatf("RST %0d 1", cycle));
          fork
            axil_write(e[11:0], f[31:0], 1'b0, write_resp, write_aborted, write_cycle);
            axil_read(b[11:0], 1'b0, data, read_resp, read_aborted, read_cycle);
          join
          if (write_aborted || read_aborted) fail("request after rst_n cut short");
          else if (write_resp != OKAY || read_resp != OKAY)
            fail($sformatf(
                 "requests after rst_n got responses %0d and %0d", write_resp, read_resp));
          else if ((data & d[31:0]) != (c[31:0] & d[31:0]))
            fail($sformatf("read of %03x after rst_n returned %08x, expected %08x", b[11:0],
                           data, c[31:0]));
        end
        "SPIN": begin
          logic [31:0] data;
          logic [1:0] resp;
          bit aborted;
          bit seen;
          longint unsigned done_cycle;
          longint unsigned deadline;
          a = argument(op);
          b = argument(op);
          deadline = cycle + b;
          seen = 1'b0;
          while (!seen) begin
            axil_read(a[11:0], 1'b0, data, resp, aborted, done_cycle);
            seen = aborted || !rst_n;
            if (stop_run) break;
            if (cycle > deadline) begin
              fail("reset did not come");
              stop_run = 1'b1;
              break;
            end
          end
          while (seen && !rst_n) @(posedge clk);
          $fwrite(log_fd, "SPUN %0d\n", cycle);
        end

        // Transform progress
        "XFMARK": begin
          xf_mark = xform_starts;
          xf_done_mark = xform_dones;
        end
        "WAITXF": begin
          longint unsigned deadline;
          a = argument(op);
          b = argument(op);
          deadline = cycle + b;
          while (xform_starts < xf_mark + a[31:0]) begin
            @(posedge clk);
            if (cycle > deadline) begin
              fail($sformatf("transform %0d did not start", xf_mark + a[31:0]));
              stop_run = 1'b1;
              break;
            end
          end
          $fwrite(log_fd, "XF %0d %0d\n", cycle, xform_starts);
        end

        "WAITXFDONE": begin
          longint unsigned deadline;
          a = argument(op);
          b = argument(op);
          deadline = cycle + b;
          while (xform_dones < xf_done_mark + a[31:0]) begin
            @(posedge clk);
            if (cycle > deadline) begin
              fail($sformatf("transform %0d did not finish", xf_done_mark + a[31:0]));
              stop_run = 1'b1;
              break;
            end
          end
          $fwrite(log_fd, "XF %0d %0d\n", cycle, xform_starts);
        end

        "END": break;
        default: begin
          fail($sformatf("unknown command %s", op));
          stop_run = 1'b1;
        end
      endcase
    end
  endtask
  /* verilator lint_on UNUSEDSIGNAL */

  // ---------------------------------------------------------------------------
  // Run
  // ---------------------------------------------------------------------------
  initial begin
    string log_path;
    points = POINTS;
    max_cycles = 0;
    void'($value$plusargs("max_cycles=%d", max_cycles));
    if (!$value$plusargs("case=%s", case_dir)) case_dir = ".";
    log_path = {case_dir, "/log.txt"};
    void'($value$plusargs("log=%s", log_path));
    log_fd = $fopen(log_path, "w");

    rst_n = 1'b0;
    drv_awvalid = 1'b0;
    drv_wvalid = 1'b0;
    drv_bready = 1'b0;
    drv_arvalid = 1'b0;
    drv_rready = 1'b0;
    drv_awaddr = '0;
    drv_wdata = '0;
    drv_wstrb = '1;
    drv_prot = '0;
    drv_araddr = '0;
    bp_ar = 0;
    bp_r = 0;
    bp_aw = 0;
    bp_w = 0;
    bp_b = 0;
    read_latency_min = 2;
    read_latency_max = 2;
    write_latency_min = 2;
    write_latency_max = 2;
    watch_low = '0;
    watch_high = '0;
    desc_low = '0;
    desc_high = '0;
    foreach (error_ranges[s]) error_ranges[s].active = 1'b0;
    load_memory({case_dir, "/mem.txt"});
    cmd_fd = $fopen({case_dir, "/cmd.txt"}, "r");
    if (cmd_fd == 0) fail("cannot open cmd.txt");

    repeat (INITIAL_RESET_CYCLES) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    // Both domains leave reset before the first command. The sample FIFO can
    // refuse a capture START for eight fe_clk periods after the later of the
    // two resets rises, so nine rising edges are awaited.
    while (!fe_rst_n) @(posedge clk);
    repeat (RESET_SETTLE_EDGES) @(posedge fe_clk);
    @(posedge clk);

    if (cmd_fd != 0) run_commands();
    if (front_end.armed_count != front_end.checked_count)
      fail("the sample expected first after fe_rst_n was never reached");

    finished = 1'b1;
    memory_model.report_stalls();
    $fwrite(log_fd, "DONE %0d %0d %0d\n", cycle, xform_starts, xform_dones);
    $display("TB_DONE errors=%0d cycles=%0d transforms=%0d", errors, cycle, xform_dones);
    $fclose(log_fd);
    $finish;
  end

endmodule
