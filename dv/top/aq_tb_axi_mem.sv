// =============================================================================
// aq_tb_axi_mem.sv  Behavioral AXI4 memory with protocol checks
// =============================================================================

// Testbench processes keep their own state in blocking assignments. Signals
// into the design are driven with nonblocking assignments.
/* verilator lint_off BLKSEQ */

// Testbench state carries declared start values, because every run begins
// with all variables randomized.
/* verilator lint_off PROCASSINIT */

module aq_tb_axi_mem
  import aq_pkg::*;
  import aq_tb_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic                  arvalid,
    output logic                  arready,
    input  logic [  AXI_ID_W-1:0] arid,
    input  logic [AXI_ADDR_W-1:0] araddr,
    input  logic [           7:0] arlen,
    input  logic [           2:0] arsize,
    input  logic [           1:0] arburst,
    input  logic                  arlock,
    input  logic [           3:0] arcache,
    input  logic [           2:0] arprot,

    output logic                  rvalid,
    input  logic                  rready,
    output logic [  AXI_ID_W-1:0] rid,
    output logic [AXI_DATA_W-1:0] rdata,
    output logic [           1:0] rresp,
    output logic                  rlast,

    input  logic                  awvalid,
    output logic                  awready,
    input  logic [  AXI_ID_W-1:0] awid,
    input  logic [AXI_ADDR_W-1:0] awaddr,
    input  logic [           7:0] awlen,
    input  logic [           2:0] awsize,
    input  logic [           1:0] awburst,
    input  logic                  awlock,
    input  logic [           3:0] awcache,
    input  logic [           2:0] awprot,

    input  logic                  wvalid,
    output logic                  wready,
    input  logic [AXI_DATA_W-1:0] wdata,
    input  logic [           7:0] wstrb,
    input  logic                  wlast,

    output logic                bvalid,
    input  logic                bready,
    output logic [AXI_ID_W-1:0] bid,
    output logic [         1:0] bresp
);

  // ---------------------------------------------------------------------------
  // Constants and types
  // ---------------------------------------------------------------------------
  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam int MAX_OUTSTANDING_READS = 4;
  localparam logic [63:0] ERROR_DATA = 64'hBAD0_BAD0_BAD0_BAD0;
  localparam logic [63:0] UNWRITTEN_DATA = 64'hA5A5_0000_0000_0000;

  typedef enum int {
    KIND_DESCRIPTOR,
    KIND_CHIP,
    KIND_RECORD,
    KINDS
  } kind_e;

  typedef enum int {
    CHANNEL_AR,
    CHANNEL_R,
    CHANNEL_AW,
    CHANNEL_W,
    CHANNEL_B,
    CHANNELS
  } channel_e;

  typedef struct {
    logic [31:0]     addr;
    int unsigned     beats;
    int unsigned     done;
    longint unsigned due;
    logic [31:0]     resp_bits;
    logic [1:0]      resp_or;
  } read_burst_t;

  typedef struct {
    logic [31:0]     addr;
    int unsigned     beats;
    longint unsigned accepted;
  } write_addr_t;

  typedef struct {
    logic [63:0] data;
    logic [7:0]  strb;
    logic        last;
  } write_beat_t;

  typedef struct {
    logic [31:0]     addr;
    logic [1:0]      resp;
    longint unsigned due;
  } write_resp_t;

  read_burst_t reads[$];
  write_addr_t write_addrs[$];
  write_beat_t write_beats[$];
  write_resp_t write_resps[$];

  logic arready_q;
  logic rvalid_q;
  logic [63:0] rdata_q;
  logic [1:0] rresp_q;
  logic rlast_q;
  logic awready_q;
  logic wready_q;
  logic bvalid_q;
  logic [1:0] bresp_q;

  int unsigned reset_cycles = 0;
  int unsigned outstanding_reads = 0;

  // Manager stability tracking
  logic ar_waiting = 1'b0;
  logic [AXI_ADDR_W-1:0] ar_addr_held;
  logic [7:0] ar_len_held;
  logic aw_waiting = 1'b0;
  logic [AXI_ADDR_W-1:0] aw_addr_held;
  logic [7:0] aw_len_held;
  logic w_waiting = 1'b0;
  logic ar_stalled = 1'b0;
  logic aw_stalled = 1'b0;
  logic w_stalled = 1'b0;
  logic [63:0] w_data_held;
  logic w_last_held;

  // Handshakes of each kind and channel, and those the model held back
  int unsigned handshakes[KINDS][CHANNELS];
  int unsigned stalled[KINDS][CHANNELS];
  logic r_withheld = 1'b0;
  logic b_withheld = 1'b0;

  initial begin
    foreach (handshakes[k, c]) begin
      handshakes[k][c] = 0;
      stalled[k][c] = 0;
    end
  end

  // ---------------------------------------------------------------------------
  // Outputs, forced low in reset
  // ---------------------------------------------------------------------------
  assign arready = arready_q && rst_n;
  assign rvalid = rvalid_q && rst_n;
  assign rid = '0;
  assign rdata = rdata_q;
  assign rresp = rresp_q;
  assign rlast = rlast_q;
  assign awready = awready_q && rst_n;
  assign wready = wready_q && rst_n;
  assign bvalid = bvalid_q && rst_n;
  assign bid = '0;
  assign bresp = bresp_q;

  // ---------------------------------------------------------------------------
  // Error ranges
  // ---------------------------------------------------------------------------
  function automatic logic [1:0] error_resp(input bit write, input logic [31:0] addr);
    for (int s = 0; s < ERROR_SLOTS; s++) begin
      if (error_ranges[s].active && error_ranges[s].write == write && error_ranges[s].count != 0
          && addr >= error_ranges[s].low && addr < error_ranges[s].high)
        return error_ranges[s].resp;
    end
    return RESP_OKAY;
  endfunction

  function automatic void consume_errors(input bit write, input logic [31:0] addr,
                                         input int unsigned beats);
    for (int s = 0; s < ERROR_SLOTS; s++) begin
      if (error_ranges[s].active && error_ranges[s].write == write && error_ranges[s].count > 0
          && addr < error_ranges[s].high && addr + 8 * beats > error_ranges[s].low)
        error_ranges[s].count--;
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Stall counts
  // ---------------------------------------------------------------------------
  function automatic kind_e read_kind(input logic [31:0] addr);
    return (addr >= desc_low && addr < desc_high) ? KIND_DESCRIPTOR : KIND_CHIP;
  endfunction

  function automatic void count(input kind_e kind, input channel_e channel, input logic held);
    handshakes[kind][channel]++;
    if (held) stalled[kind][channel]++;
  endfunction

  // Called by the testbench before it closes the log
  function automatic void report_stalls();
    string kind_names[KINDS] = '{"desc", "chip", "record"};
    string channel_names[CHANNELS] = '{"ar", "r", "aw", "w", "b"};
    for (int k = 0; k < KINDS; k++) begin
      for (int c = 0; c < CHANNELS; c++) begin
        if ((k == KIND_RECORD) == (c >= CHANNEL_AW))
          $fwrite(log_fd, "STALL %s %s %0d %0d\n", kind_names[k], channel_names[c],
                  stalled[k][c], handshakes[k][c]);
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Address rules shared by both directions
  // ---------------------------------------------------------------------------
  function automatic void check_request(
      input string name, input logic [AXI_ID_W-1:0] id, input logic [31:0] addr,
      input logic [7:0] len, input logic [2:0] size, input logic [1:0] burst, input logic lock,
      input logic [3:0] cache, input logic [2:0] prot);
    if (id != '0) fail($sformatf("%s ID %0d, expected 0", name, id));
    if (len > 8'd15) fail($sformatf("%s burst of %0d beats exceeds 16", name, len + 1));
    if (size != 3'd3) fail($sformatf("%s size %0d, expected 3", name, size));
    if (burst != 2'b01) fail($sformatf("%s burst type %0d, expected INCR", name, burst));
    if (lock != 1'b0) fail($sformatf("%s lock set", name));
    if (cache != 4'b0011) fail($sformatf("%s cache %b, expected 0011", name, cache));
    if (prot != 3'd0) fail($sformatf("%s prot %0d, expected 0", name, prot));
    if (addr[2:0] != 3'd0) fail($sformatf("%s address %08x not 8-byte aligned", name, addr));
    if ({20'd0, addr[11:0]} + 32'(len + 1) * 8 > 32'd4096)
      fail($sformatf("%s at %08x, %0d beats, crosses a 4 KB boundary", name, addr, len + 1));
  endfunction

  // ---------------------------------------------------------------------------
  // Memory model
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    if (!rst_n) begin
      reset_cycles++;
      if (reset_cycles > 1 && (arvalid || awvalid || wvalid))
        fail("manager VALID high during reset");
      reads.delete();
      write_addrs.delete();
      write_beats.delete();
      write_resps.delete();
      outstanding_reads = 0;
      ar_waiting = 1'b0;
      aw_waiting = 1'b0;
      w_waiting = 1'b0;
      r_withheld = 1'b0;
      b_withheld = 1'b0;
      read_active = 1'b0;
      write_active = 1'b0;
      read_beat = 0;
      write_beat = 0;
      arready_q <= 1'b0;
      rvalid_q  <= 1'b0;
      rlast_q   <= 1'b0;
      awready_q <= 1'b0;
      wready_q  <= 1'b0;
      bvalid_q  <= 1'b0;
    end else begin
      reset_cycles = 0;

      // Manager holds VALID and payload until accepted. A handshake after a
      // clock of waiting met the model's backpressure.
      ar_stalled = ar_waiting;
      aw_stalled = aw_waiting;
      w_stalled  = w_waiting;
      if (ar_waiting && (!arvalid || araddr != ar_addr_held || arlen != ar_len_held))
        fail("AR dropped or changed before ARREADY");
      if (aw_waiting && (!awvalid || awaddr != aw_addr_held || awlen != aw_len_held))
        fail("AW dropped or changed before AWREADY");
      if (w_waiting && (!wvalid || wdata != w_data_held || wlast != w_last_held))
        fail("W dropped or changed before WREADY");
      ar_waiting = arvalid && !arready;
      ar_addr_held = araddr;
      ar_len_held = arlen;
      aw_waiting = awvalid && !awready;
      aw_addr_held = awaddr;
      aw_len_held = awlen;
      w_waiting = wvalid && !wready;
      w_data_held = wdata;
      w_last_held = wlast;

      // Read address
      if (arvalid && arready) begin
        read_burst_t burst;
        check_request("AR", arid, araddr, arlen, arsize, arburst, arlock, arcache, arprot);
        count(read_kind(araddr), CHANNEL_AR, ar_stalled);
        if (outstanding_reads >= MAX_OUTSTANDING_READS)
          fail($sformatf("read at %08x makes %0d outstanding reads", araddr, outstanding_reads + 1
               ));
        burst.addr = araddr;
        burst.beats = int'(arlen) + 1;
        burst.done = 0;
        burst.due = cycle + longint'(pick(read_latency_min, read_latency_max));
        burst.resp_bits = '0;
        burst.resp_or = RESP_OKAY;
        for (int b = 0; b < 16; b++) begin
          logic [1:0] resp;
          resp = (b < burst.beats) ? error_resp(1'b0, araddr + 32'(8 * b)) : RESP_OKAY;
          burst.resp_bits[2*b+:2] = resp;
          burst.resp_or |= resp;
        end
        consume_errors(1'b0, araddr, burst.beats);
        reads.push_back(burst);
        outstanding_reads++;
        $fwrite(log_fd, "AR %0d %08x %0d\n", cycle, araddr, burst.beats);
      end

      // Read data
      if (rvalid && rready) begin
        count(read_kind(reads[0].addr), CHANNEL_R, r_withheld);
        r_withheld = 1'b0;
        reads[0].done++;
        read_beat   = reads[0].done;
        read_active = 1'b1;
        if (rlast_q != (reads[0].done == reads[0].beats)) fail("RLAST misplaced in the model");
        if (reads[0].done == reads[0].beats) begin
          $fwrite(log_fd, "RB %0d %08x %0d %0d\n", cycle, reads[0].addr, reads[0].beats,
                  reads[0].resp_or);
          void'(reads.pop_front());
          outstanding_reads--;
          read_active = 1'b0;
          read_beat   = 0;
        end
      end
      if (!(rvalid_q && !rready)) begin
        if (reads.size() > 0 && cycle >= reads[0].due && chance(bp_r)) begin
          r_withheld = 1'b1;
          rvalid_q <= 1'b0;
          rlast_q  <= 1'b0;
        end else if (reads.size() > 0 && cycle >= reads[0].due) begin
          logic [31:0] addr;
          longint unsigned key;
          logic [1:0] resp;
          addr = reads[0].addr + 32'(8 * reads[0].done);
          key  = longint'(addr[31:3]);
          resp = reads[0].resp_bits[2*reads[0].done+:2];
          if (resp != RESP_OKAY) rdata_q <= ERROR_DATA;
          else if (memory.exists(key)) rdata_q <= memory[key];
          else begin
            rdata_q <= UNWRITTEN_DATA | 64'(addr);
            fail($sformatf("read of unwritten address %08x", addr));
          end
          rresp_q  <= resp;
          rlast_q  <= (reads[0].done + 1 == reads[0].beats);
          rvalid_q <= 1'b1;
        end else begin
          rvalid_q <= 1'b0;
          rlast_q  <= 1'b0;
        end
      end

      // Write address and data
      if (awvalid && awready) begin
        write_addr_t request;
        check_request("AW", awid, awaddr, awlen, awsize, awburst, awlock, awcache, awprot);
        count(KIND_RECORD, CHANNEL_AW, aw_stalled);
        request.addr = awaddr;
        request.beats = int'(awlen) + 1;
        request.accepted = cycle;
        write_addrs.push_back(request);
        if (awaddr >= watch_low && awaddr < watch_high) watch_hits++;
        $fwrite(log_fd, "AW %0d %08x %0d\n", cycle, awaddr, request.beats);
      end
      if (wvalid && wready) begin
        write_beat_t beat;
        if (wstrb != 8'hFF) fail($sformatf("write strobes %02x, expected FF", wstrb));
        count(KIND_RECORD, CHANNEL_W, w_stalled);
        beat.data = wdata;
        beat.strb = wstrb;
        beat.last = wlast;
        write_beats.push_back(beat);
        write_beat++;
        write_active = !wlast;
        if (wlast) write_beat = 0;
      end

      // Complete a burst once its address and all beats are in
      if (write_addrs.size() > 0 && write_beats.size() >= write_addrs[0].beats) begin
        write_addr_t request;
        write_resp_t response;
        string line;
        request = write_addrs.pop_front();
        response.addr = request.addr;
        response.resp = RESP_OKAY;
        for (int b = 0; b < int'(request.beats); b++)
        response.resp |= error_resp(1'b1, request.addr + 32'(8 * b));
        consume_errors(1'b1, request.addr, request.beats);
        line = $sformatf(
            "W %0d %0d %08x %0d %0d",
            request.accepted,
            cycle,
            request.addr,
            request.beats,
            response.resp
        );
        for (int b = 0; b < int'(request.beats); b++) begin
          write_beat_t beat;
          logic [63:0] merged;
          longint unsigned key;
          beat = write_beats.pop_front();
          if (beat.last != (b == int'(request.beats) - 1))
            fail($sformatf(
                 "WLAST %0d on beat %0d of %0d at %08x",
                 beat.last,
                 b + 1,
                 request.beats,
                 request.addr
                 ));
          key = longint'(request.addr[31:3]) + longint'(b);
          merged = memory.exists(key) ? memory[key] : '0;
          for (int i = 0; i < 8; i++) if (beat.strb[i]) merged[8*i+:8] = beat.data[8*i+:8];
          if (response.resp == RESP_OKAY) memory[key] = merged;
          line = {line, $sformatf(" %016x", beat.data)};
        end
        $fwrite(log_fd, "%s\n", line);
        response.due = cycle + longint'(pick(write_latency_min, write_latency_max));
        write_resps.push_back(response);
      end

      // Write response
      if (bvalid && bready) begin
        write_resp_t response;
        response = write_resps.pop_front();
        count(KIND_RECORD, CHANNEL_B, b_withheld);
        b_withheld = 1'b0;
        $fwrite(log_fd, "B %0d %08x %0d\n", cycle, response.addr, response.resp);
      end
      if (!(bvalid_q && !bready)) begin
        if (write_resps.size() > 0 && cycle >= write_resps[0].due && chance(bp_b)) begin
          b_withheld = 1'b1;
          bvalid_q <= 1'b0;
        end else if (write_resps.size() > 0 && cycle >= write_resps[0].due) begin
          bresp_q  <= write_resps[0].resp;
          bvalid_q <= 1'b1;
        end else begin
          bvalid_q <= 1'b0;
        end
      end

      arready_q <= !chance(bp_ar);
      awready_q <= !chance(bp_aw);
      wready_q  <= !chance(bp_w);
    end
  end

endmodule
