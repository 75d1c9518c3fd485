// =============================================================================
// tb_aq_sync.sv  aq_sync testbench against a delay-line model
// =============================================================================

module tb_aq_sync;

  localparam int CASES = 3;
  localparam int WIDTHS[CASES] = '{1, 13, 8};
  localparam int DEPTHS[CASES] = '{2, 3, 4};
  localparam logic [15:0] RESET_VALUES[CASES] = '{16'h0001, 16'h1a5b, 16'h00a5};
  localparam int CYCLES = 4000;
  localparam int MIN_RESETS = 20;

  logic clk;
  logic rst_n;
  int cycle;
  int resets;
  int reset_left;
  int seed;
  int errors[CASES];
  int checks[CASES];

  initial begin
    clk        = 1'b0;
    rst_n      = 1'b0;
    cycle      = 0;
    resets     = 0;
    reset_left = 3;
    seed       = 1;
    for (int c = 0; c < CASES; c++) begin
      errors[c] = 0;
      checks[c] = 0;
    end
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
  end

  always #5 clk = !clk;

  // ---------------------------------------------------------------------------
  // Reset pulses
  // ---------------------------------------------------------------------------
  // Stimulus changes on the falling edge, so it never races the design.

  always @(negedge clk) begin
    cycle <= cycle + 1;
    if (reset_left > 0) begin
      rst_n      <= 1'b0;
      reset_left <= reset_left - 1;
    end else if ($urandom_range(63) == 0) begin
      rst_n      <= 1'b0;
      reset_left <= int'($urandom_range(3));
      resets     <= resets + 1;
    end else begin
      rst_n <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Cases
  // ---------------------------------------------------------------------------
  for (genvar c = 0; c < CASES; c++) begin : gen_case
    localparam int WIDTH = WIDTHS[c];
    localparam int STAGES = DEPTHS[c];
    localparam logic [WIDTH-1:0] RESET_VALUE = WIDTH'(RESET_VALUES[c]);

    logic [WIDTH-1:0] d;
    logic [WIDTH-1:0] q;
    logic [WIDTH-1:0] model       [STAGES];
    logic             model_known;

    initial begin
      d           = '0;
      model_known = 1'b0;
    end

    aq_sync #(
        .WIDTH      (WIDTH),
        .STAGES     (STAGES),
        .RESET_VALUE(RESET_VALUE)
    ) u_sync (
        .clk  (clk),
        .rst_n(rst_n),
        .d    (d),
        .q    (q)
    );

    // Delay line model
    always @(posedge clk) begin
      if (!rst_n) begin
        for (int i = 0; i < STAGES; i++) begin
          model[i] <= RESET_VALUE;
        end
        model_known <= 1'b1;
      end else begin
        model[0] <= d;
        for (int i = 1; i < STAGES; i++) begin
          model[i] <= model[i-1];
        end
      end
    end

    // Compare and drive
    always @(negedge clk) begin
      d <= WIDTH'($urandom);
      if (model_known) begin
        checks[c] <= checks[c] + 1;
        if (q !== model[STAGES-1]) begin
          errors[c] <= errors[c] + 1;
          $display("tb_aq_sync: case %0d cycle %0d q %h, model %h", c, cycle, q, model[STAGES-1]);
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Result
  // ---------------------------------------------------------------------------
  initial begin
    wait (cycle == CYCLES);
    for (int c = 0; c < CASES; c++) begin
      if (errors[c] != 0 || checks[c] < CYCLES - 10) begin
        $fatal(1, "FAIL: aq_sync case %0d, %0d errors in %0d checks", c, errors[c], checks[c]);
      end
    end
    if (resets < MIN_RESETS) begin
      $fatal(1, "FAIL: aq_sync, only %0d resets in %0d cycles", resets, CYCLES);
    end
    $display("PASS: aq_sync, %0d cases, %0d cycles, %0d resets", CASES, CYCLES, resets);
    $finish;
  end

endmodule
