// =============================================================================
// tb_aq_fifo_case.sv  One aq_fifo against a queue model
// =============================================================================

module tb_aq_fifo_case #(
    parameter int CASE  = 0,
    parameter int DEPTH = 2,
    parameter int SEED  = 1
) (
    input  logic clk,
    output logic done,
    output int   errors
);

  localparam int WIDTH = 16;
  localparam int COUNT_W = $clog2(DEPTH + 1);
  localparam int SEGMENTS = 12;
  localparam int SEGMENT_CYCLES = 400;
  localparam int RATE_CYCLES = 200;

  // Percent chance of in_valid and out_ready per segment
  localparam int IN_PERCENT[SEGMENTS] = '{90, 30, 70, 100, 50, 95, 20, 80, 60, 100, 90, 40};
  localparam int OUT_PERCENT[SEGMENTS] = '{30, 90, 70, 10, 50, 60, 20, 80, 95, 100, 50, 40};

  // Segments followed by a reset, chosen so the FIFO holds words when it comes
  localparam logic [SEGMENTS-1:0] RESET_AFTER = 12'b0101_0010_1001;

  logic               rst_n;
  logic               in_valid;
  logic               in_ready;
  logic [  WIDTH-1:0] in_data;
  logic               out_valid;
  logic               out_ready;
  logic [  WIDTH-1:0] out_data;
  logic [COUNT_W-1:0] count;

  aq_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_ready (in_ready),
      .in_data  (in_data),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data (out_data),
      .count    (count)
  );

  // ---------------------------------------------------------------------------
  // Random source
  // ---------------------------------------------------------------------------
  logic [31:0] random_state;

  function automatic logic [31:0] next_random(input logic [31:0] state);
    logic [31:0] x;
    x = state;
    x ^= x << 13;
    x ^= x >> 17;
    x ^= x << 5;
    return x;
  endfunction

  task automatic roll(input int percent, output logic hit);
    random_state = next_random(random_state);
    hit = (random_state % 100) < 32'(percent);
  endtask

  // ---------------------------------------------------------------------------
  // Model and checks
  // ---------------------------------------------------------------------------
  logic [WIDTH-1:0] model                    [$];
  logic             taken = 1'b0;
  logic             rate_window = 1'b0;
  logic             first_after_reset = 1'b0;
  int               words = 0;
  int               resets = 0;
  int               resets_with_data = 0;
  int               first_cycle_pushes = 0;
  int               rate_pops = 0;

  task automatic fail(input string message);
    $display("ERROR: aq_fifo case %0d (DEPTH=%0d) at %0t: %s", CASE, DEPTH, $time, message);
    errors++;
  endtask

  always @(posedge clk) begin
    taken = 1'b0;
    if (!rst_n) begin
      model.delete();
    end else begin
      if (int'(count) != model.size()) begin
        fail($sformatf("count %0d, model holds %0d", count, model.size()));
      end
      if (in_ready != (model.size() < DEPTH)) begin
        fail($sformatf("in_ready %0b with %0d words held", in_ready, model.size()));
      end
      if (out_valid != (model.size() > 0)) begin
        fail($sformatf("out_valid %0b with %0d words held", out_valid, model.size()));
      end

      if (first_after_reset) begin
        if (in_valid && in_ready) begin
          first_cycle_pushes++;
        end else begin
          fail("push in the first cycle after reset not taken");
        end
      end

      if (out_valid && out_ready && model.size() > 0) begin
        if (out_data != model[0]) begin
          fail($sformatf("out_data %h, expected %h", out_data, model[0]));
        end
        void'(model.pop_front());
        words++;
        if (rate_window) begin
          rate_pops++;
        end
      end

      if (in_valid && in_ready) begin
        model.push_back(in_data);
        taken = 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------
  task automatic drive(input int in_percent, input int out_percent);
    logic hit;
    @(negedge clk);
    first_after_reset = 1'b0;
    if (!in_valid || taken) begin
      roll(in_percent, hit);
      in_valid = hit;
      random_state = next_random(random_state);
      in_data = random_state[WIDTH-1:0];
    end
    roll(out_percent, hit);
    out_ready = hit;
  endtask

  task automatic apply_reset(input int cycles);
    resets++;
    if (model.size() > 0) begin
      resets_with_data++;
    end
    @(negedge clk);
    rst_n = 1'b0;
    repeat (cycles) @(negedge clk);
    rst_n             = 1'b1;
    first_after_reset = 1'b1;
    in_valid          = 1'b1;
    random_state      = next_random(random_state);
    in_data           = random_state[WIDTH-1:0];
    out_ready         = 1'b1;
  endtask

  initial begin
    int run_seed;
    run_seed = 1;
    void'($value$plusargs("seed=%d", run_seed));
    random_state = next_random(32'(SEED) * 32'h9E37_79B9 + 32'(run_seed) * 32'h85EB_CA6B);
    done         = 1'b0;
    errors       = 0;
    rst_n        = 1'b0;
    in_valid     = 1'b0;
    in_data      = '0;
    out_ready    = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    for (int segment = 0; segment < SEGMENTS; segment++) begin
      repeat (SEGMENT_CYCLES) drive(IN_PERCENT[segment], OUT_PERCENT[segment]);
      if (RESET_AFTER[segment]) begin
        apply_reset(1 + segment % 4);
      end
    end

    // Full-rate window after a warm-up
    repeat (DEPTH + 4) drive(100, 100);
    rate_window = 1'b1;
    repeat (RATE_CYCLES) drive(100, 100);
    rate_window = 1'b0;

    // Drain
    in_valid = 1'b0;
    repeat (DEPTH + 4) drive(0, 100);
    if (model.size() != 0 || out_valid) begin
      fail($sformatf("%0d words left after drain", model.size()));
    end

    // Rate rules: one word per clock from DEPTH 2, one per two clocks at DEPTH 1
    if (DEPTH >= 2 && rate_pops != RATE_CYCLES) begin
      fail($sformatf("%0d words in %0d full-rate cycles", rate_pops, RATE_CYCLES));
    end
    if (DEPTH == 1 && rate_pops < RATE_CYCLES / 2) begin
      fail($sformatf("%0d words in %0d full-rate cycles", rate_pops, RATE_CYCLES));
    end
    if (resets_with_data == 0) begin
      fail("no reset hit the FIFO while it held words");
    end

    $display(
        "%s aq_fifo DEPTH=%0d: %0d words, %0d resets (%0d with words held), %0d first-cycle pushes, full-rate %0.2f words/clock",
        $test$plusargs("no_figures") ? "INFO:" : "FIGURE:", DEPTH, words, resets, resets_with_data,
        first_cycle_pushes, real'(rate_pops) / real'(RATE_CYCLES));
    done = 1'b1;
  end

endmodule
