// =============================================================================
// tb_aq_async_fifo_case.sv  One aq_async_fifo under traffic and resets
// =============================================================================

module tb_aq_async_fifo_case #(
    parameter int CASE    = 0,
    parameter int ADDR_W  = 2,
    parameter int WR_HALF = 1700,
    parameter int RD_HALF = 2900,
    parameter int SEED    = 1,
    parameter int EVENTS  = 40
) (
    output logic done,
    output int   errors
);

  localparam int TAG_W = 24;
  localparam int WIDTH = TAG_W + 16;
  localparam int SLOW_HALF = (WR_HALF > RD_HALF) ? WR_HALF : RD_HALF;
  localparam int TRAFFIC_CYCLES = 300;
  localparam int POWER_UP_CYCLES = 16;
  localparam int WATCHDOG_CYCLES = 200000;

  // Both sides must be running again this long after the last reset ends
  localparam longint EXIT_LIMIT = 64 * 2 * SLOW_HALF;

  // The read side has seen a write-side reset this long after it was asserted
  localparam longint SEEN_DELAY = 2 * WR_HALF + 4 * 2 * RD_HALF;

  // A reset of one side must reach the other side within this time
  localparam longint ENTRY_LIMIT = 2 * RD_HALF + 2 * WR_HALF + 8 * 2 * SLOW_HALF;

  typedef enum int {
    WRITE_ONLY,
    READ_ONLY,
    BOTH,
    WRITE_SHORT,
    READ_SHORT,
    WRITE_AGAIN_IN_HANDSHAKE,
    READ_DURING_WRITE,
    READ_AT_WRITE_EXIT,
    STORM,
    KINDS
  } reset_kind_e;

  logic             wr_clk = 1'b0;
  logic             wr_rst_n;
  logic             wr_valid;
  logic             wr_ready;
  logic [WIDTH-1:0] wr_data;
  logic             wr_in_reset;
  logic             rd_clk = 1'b0;
  logic             rd_rst_n;
  logic             rd_valid;
  logic             rd_ready;
  logic [WIDTH-1:0] rd_data;
  logic             rd_in_reset;

  always #(WR_HALF) wr_clk = !wr_clk;
  always #(RD_HALF) rd_clk = !rd_clk;

  aq_async_fifo #(
      .WIDTH (WIDTH),
      .ADDR_W(ADDR_W)
  ) u_dut (
      .wr_clk     (wr_clk),
      .wr_rst_n   (wr_rst_n),
      .wr_valid   (wr_valid),
      .wr_ready   (wr_ready),
      .wr_data    (wr_data),
      .wr_in_reset(wr_in_reset),
      .rd_clk     (rd_clk),
      .rd_rst_n   (rd_rst_n),
      .rd_valid   (rd_valid),
      .rd_ready   (rd_ready),
      .rd_data    (rd_data),
      .rd_in_reset(rd_in_reset)
  );

  // ---------------------------------------------------------------------------
  // Random source
  // ---------------------------------------------------------------------------
  function automatic logic [31:0] next_random(input logic [31:0] state);
    logic [31:0] x;
    x = state;
    x ^= x << 13;
    x ^= x >> 17;
    x ^= x << 5;
    return x;
  endfunction

  function automatic int pick(inout logic [31:0] state, input int low, input int high);
    state = next_random(state);
    return low + int'(state % 32'(high - low + 1));
  endfunction

  // Word for a tag, upper bits scrambled to catch corrupted data
  function automatic logic [WIDTH-1:0] word_of(input logic [TAG_W-1:0] tag);
    logic [15:0] upper;
    upper = 16'(tag * 24'd40503) ^ 16'hA5C3;
    return {upper, tag};
  endfunction

  task automatic fail(input string message);
    $display("ERROR: aq_async_fifo case %0d at %0t: %s", CASE, $time, message);
    errors++;
  endtask

  // ---------------------------------------------------------------------------
  // Shared state
  // ---------------------------------------------------------------------------
  int                 wr_percent = 80;
  int                 rd_percent = 80;
  logic               draining = 1'b0;
  longint             last_release = 0;
  longint             wr_reset_since = -1;
  longint             rd_reset_since = -1;

  int unsigned        wr_tag_next = 0;
  int unsigned        floor_tag = 0;
  int unsigned        pending_floor             [    $];
  longint             pending_after             [    $];
  int unsigned        last_tag = 0;
  logic               have_read = 1'b0;
  logic               reset_since_read = 1'b1;

  int                 reads = 0;
  int                 wr_exits = 0;
  int                 rd_exits = 0;
  int                 first_cycle_writes = 0;
  int                 write_resets = 0;
  int                 read_resets = 0;
  int                 resets_in_flight = 0;
  int                 reset_count               [KINDS];
  int                 wr_cycles = 0;

  // ---------------------------------------------------------------------------
  // Writer
  // ---------------------------------------------------------------------------
  logic        [31:0] wr_random;
  logic               wr_taken = 1'b0;
  logic               wr_in_reset_before = 1'b1;
  int                 wr_running_cycles = 0;

  always @(negedge wr_clk) begin
    logic force_attempt;
    force_attempt = !wr_rst_n || wr_in_reset || wr_running_cycles < 2;
    if (!wr_valid || wr_taken) begin
      wr_valid = !draining && (force_attempt || pick(wr_random, 0, 99) < wr_percent);
    end
    wr_data = word_of(TAG_W'(wr_tag_next));
  end

  always @(posedge wr_clk) begin
    wr_taken = 1'b0;
    wr_cycles++;
    if (wr_cycles > WATCHDOG_CYCLES) begin
      $fatal(1, "FAIL: aq_async_fifo case %0d watchdog after %0d write cycles", CASE, wr_cycles);
    end

    if (!wr_rst_n && !wr_in_reset) begin
      fail("wr_in_reset low while wr_rst_n is asserted");
    end
    if (wr_in_reset && wr_ready) begin
      fail("wr_ready high in reset");
    end
    if (rd_reset_since >= 0 && $time - rd_reset_since > ENTRY_LIMIT && !wr_in_reset) begin
      fail("write side running while the read side is held in reset");
    end
    if (wr_in_reset && wr_rst_n && rd_rst_n && $time - last_release > EXIT_LIMIT) begin
      fail("write side stuck in reset");
    end

    if (wr_in_reset_before && !wr_in_reset) begin
      wr_exits++;
      if (!wr_ready) begin
        fail("wr_ready low in the first cycle after reset");
      end else if (wr_valid) begin
        first_cycle_writes++;
      end
    end

    if (wr_valid && wr_ready) begin
      if (wr_data != word_of(TAG_W'(wr_tag_next))) begin
        fail("writer sent a wrong word");
      end
      wr_tag_next++;
      wr_taken = 1'b1;
    end

    wr_running_cycles  = wr_in_reset ? 0 : wr_running_cycles + 1;
    wr_in_reset_before = wr_in_reset;
  end

  // ---------------------------------------------------------------------------
  // Reader
  // ---------------------------------------------------------------------------
  logic [31:0] rd_random;
  logic        rd_in_reset_before = 1'b1;
  int          rd_running_cycles = 0;

  always @(negedge rd_clk) begin
    logic force_attempt;
    force_attempt = !rd_rst_n || rd_in_reset || rd_running_cycles < 2 || draining;
    rd_ready = force_attempt || pick(rd_random, 0, 99) < rd_percent;
  end

  always @(posedge rd_clk) begin
    logic [TAG_W-1:0] tag;

    if (!rd_rst_n && !rd_in_reset) begin
      fail("rd_in_reset low while rd_rst_n is asserted");
    end
    if (rd_in_reset && rd_valid) begin
      fail("rd_valid high in reset");
    end
    if (wr_reset_since >= 0 && $time - wr_reset_since > ENTRY_LIMIT && !rd_in_reset) begin
      fail("read side running while the write side is held in reset");
    end
    if (rd_in_reset && wr_rst_n && rd_rst_n && $time - last_release > EXIT_LIMIT) begin
      fail("read side stuck in reset");
    end

    // Words accepted before a reset of either side was asserted are gone once
    // the read side has seen that reset. Until then it may still deliver them.
    if (rd_in_reset) begin
      while (pending_after.size() > 0 && pending_after[0] <= $time) begin
        if (pending_floor[0] > floor_tag) begin
          floor_tag = pending_floor[0];
        end
        void'(pending_floor.pop_front());
        void'(pending_after.pop_front());
      end
      reset_since_read = 1'b1;
    end
    if (rd_in_reset_before && !rd_in_reset) begin
      rd_exits++;
    end

    if (rd_valid && rd_ready) begin
      tag = rd_data[TAG_W-1:0];
      if (rd_data != word_of(tag)) begin
        fail($sformatf("corrupt word %h", rd_data));
      end else if (32'(tag) >= wr_tag_next) begin
        fail($sformatf("word %0d read before it was written", tag));
      end else if (have_read && 32'(tag) <= last_tag) begin
        fail($sformatf("word %0d read after word %0d", tag, last_tag));
      end else if (32'(tag) < floor_tag) begin
        fail($sformatf("stale word %0d read after a reset, first valid word is %0d", tag, floor_tag
             ));
      end else if (!reset_since_read && have_read && 32'(tag) != last_tag + 1) begin
        fail($sformatf("words %0d to %0d lost without a reset", last_tag + 1, tag - 1));
      end
      last_tag         = 32'(tag);
      have_read        = 1'b1;
      reset_since_read = 1'b0;
      reads++;
    end

    rd_running_cycles  = rd_in_reset ? 0 : rd_running_cycles + 1;
    rd_in_reset_before = rd_in_reset;
  end

  // ---------------------------------------------------------------------------
  // Resets
  // ---------------------------------------------------------------------------
  logic [31:0] reset_random;

  task automatic hold_write_reset(input int cycles);
    @(negedge wr_clk);
    write_resets++;
    wr_rst_n       = 1'b0;
    wr_reset_since = $time;
    pending_floor.push_back(wr_tag_next);
    pending_after.push_back($time + SEEN_DELAY);
    repeat (cycles) @(negedge wr_clk);
    wr_rst_n       = 1'b1;
    wr_reset_since = -1;
    last_release   = $time;
  endtask

  task automatic hold_read_reset(input int cycles);
    @(negedge rd_clk);
    read_resets++;
    rd_rst_n       = 1'b0;
    rd_reset_since = $time;
    pending_floor.push_back(wr_tag_next);
    pending_after.push_back($time);
    repeat (cycles) @(negedge rd_clk);
    rd_rst_n       = 1'b1;
    rd_reset_since = -1;
    last_release   = $time;
  endtask

  task automatic run_traffic(input int cycles);
    wr_percent = pick(reset_random, 20, 100);
    rd_percent = pick(reset_random, 20, 100);
    repeat (cycles) @(negedge rd_clk);
  endtask

  task automatic apply_reset(input reset_kind_e kind);
    int length;
    length = pick(reset_random, 1, 12);
    reset_count[kind]++;
    if (wr_tag_next != (have_read ? last_tag + 1 : 0)) begin
      resets_in_flight++;
    end

    case (kind)
      WRITE_ONLY: hold_write_reset(length);
      READ_ONLY: hold_read_reset(length);
      BOTH: begin
        fork
          hold_write_reset(length);
          begin
            repeat (pick(reset_random, 0, 6)) @(negedge rd_clk);
            hold_read_reset(pick(reset_random, 1, 12));
          end
        join
      end
      WRITE_SHORT: hold_write_reset(1);
      READ_SHORT: hold_read_reset(1);
      WRITE_AGAIN_IN_HANDSHAKE: begin
        hold_write_reset(length);
        repeat (pick(reset_random, 0, 5)) @(negedge wr_clk);
        hold_write_reset(1);
      end
      READ_DURING_WRITE: begin
        fork
          hold_write_reset(length + 8);
          begin
            repeat (pick(reset_random, 0, 4)) @(negedge rd_clk);
            hold_read_reset(1);
          end
        join
      end
      READ_AT_WRITE_EXIT: begin
        hold_write_reset(length);
        wait (!wr_in_reset);
        hold_read_reset(1);
      end
      STORM: begin
        // Short resets of either side while the handshakes of earlier ones run
        repeat (pick(
            reset_random, 4, 10
        )) begin
          case (pick(
              reset_random, 0, 2
          ))
            0: hold_write_reset(pick(reset_random, 1, 3));
            1: hold_read_reset(pick(reset_random, 1, 3));
            default: begin
              fork
                hold_write_reset(pick(reset_random, 1, 3));
                hold_read_reset(pick(reset_random, 1, 3));
              join
            end
          endcase
          repeat (pick(reset_random, 0, 12)) @(negedge wr_clk);
        end
      end
      default: fail("unknown reset kind");
    endcase
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  initial begin
    int run_seed;
    run_seed = 1;
    void'($value$plusargs("seed=%d", run_seed));
    wr_random    = next_random(32'(SEED) * 32'h9E37_79B9 + 32'(run_seed) * 32'h85EB_CA6B + 1);
    rd_random    = next_random(32'(SEED) * 32'h9E37_79B9 + 32'(run_seed) * 32'h85EB_CA6B + 2);
    reset_random = next_random(32'(SEED) * 32'h9E37_79B9 + 32'(run_seed) * 32'h85EB_CA6B + 3);
    done         = 1'b0;
    errors       = 0;
    wr_rst_n     = 1'b0;
    rd_rst_n     = 1'b0;
    wr_valid     = 1'b0;
    wr_data      = '0;
    rd_ready     = 1'b0;
    for (int kind = 0; kind < KINDS; kind++) begin
      reset_count[kind] = 0;
    end

    // Power-up: both resets together for POWER_UP_CYCLES of the slower clock,
    // then released at different times
    #(2 * POWER_UP_CYCLES * SLOW_HALF);
    fork
      begin
        repeat (pick(reset_random, 1, 4)) @(negedge wr_clk);
        wr_rst_n = 1'b1;
      end
      begin
        repeat (pick(reset_random, 1, 4)) @(negedge rd_clk);
        rd_rst_n = 1'b1;
      end
    join
    last_release = $time;

    // Every kind once in a fixed order, then random kinds
    for (int event_index = 0; event_index < EVENTS; event_index++) begin
      run_traffic(TRAFFIC_CYCLES);
      if (event_index < KINDS) begin
        apply_reset(reset_kind_e'(event_index));
      end else begin
        apply_reset(reset_kind_e'(pick(reset_random, 0, KINDS - 1)));
      end
    end

    // Last traffic, then drain everything written since the last reset
    run_traffic(TRAFFIC_CYCLES);
    draining = 1'b1;
    repeat (64) @(negedge wr_clk);
    repeat (64) @(negedge rd_clk);
    if (rd_valid) begin
      fail("words left after drain");
    end
    if (!have_read || last_tag + 1 != wr_tag_next) begin
      fail($sformatf("last word read %0d, last word written %0d", last_tag, wr_tag_next - 1));
    end

    // The run must have done what it claims
    if (reads < 1000) begin
      fail($sformatf("only %0d words read", reads));
    end
    if (resets_in_flight < EVENTS / 2) begin
      fail($sformatf("only %0d of %0d resets hit words in flight", resets_in_flight, EVENTS));
    end
    if (first_cycle_writes != wr_exits) begin
      fail($sformatf(
           "%0d of %0d write-side reset exits saw a write in the first cycle",
           first_cycle_writes,
           wr_exits
           ));
    end
    for (int kind = 0; kind < KINDS; kind++) begin
      if (reset_count[kind] == 0) begin
        fail($sformatf("reset kind %0d never applied", kind));
      end
    end

    $display(
        "%s aq_async_fifo ADDR_W=%0d, clocks %0d/%0d ps: %0d written, %0d read, %0d dropped by %0d write and %0d read resets in %0d events (%0d with words in flight), %0d first-cycle writes",
        $test$plusargs("no_figures") ? "INFO:" : "FIGURE:", ADDR_W, 2 * WR_HALF, 2 * RD_HALF,
        wr_tag_next, reads, wr_tag_next - reads, write_resets, read_resets, EVENTS,
        resets_in_flight, first_cycle_writes);
    done = 1'b1;
  end

endmodule
