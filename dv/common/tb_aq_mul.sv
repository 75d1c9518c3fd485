// =============================================================================
// tb_aq_mul.sv  aq_mul testbench top
// =============================================================================

module tb_aq_mul;

  localparam int CASES = 7;
  localparam int WATCHDOG_CYCLES = 40000;

  // Shapes of the datapath
  localparam string NAMES[CASES] = '{
      "twiddle_real",
      "twiddle_imaginary",
      "winograd_constant",
      "detect_power",
      "detect_floor_ratio",
      "store_conjugate_imaginary",
      "replica_wipe_imaginary"
  };
  localparam int A_WS[CASES] = '{28, 28, 25, 20, 20, 16, 16};
  localparam int B_WS[CASES] = '{18, 18, 18, 20, 20, 16, 5};
  localparam int TERMS[CASES] = '{2, 2, 1, 2, 1, 2, 2};
  localparam logic [1:0] NEGATES[CASES] = '{2'b10, 2'b00, 2'b00, 2'b00, 2'b00, 2'b10, 2'b10};
  localparam int DROP_WS[CASES] = '{15, 15, 12, 0, 0, 0, 0};
  localparam int OUT_WS[CASES] = '{32, 32, 31, 40, 40, 33, 22};
  localparam bit SQUARES[CASES] = '{1'b0, 1'b0, 1'b0, 1'b1, 1'b0, 1'b0, 1'b0};

  logic             clk = 1'b0;
  logic [CASES-1:0] done;
  int               errors       [CASES];
  int               cycles = 0;
  int               total_errors;
  int               run_seed;

  always #5 clk = !clk;

  // Seed the random source before any case draws from it
  initial begin
    run_seed = 1;
    void'($value$plusargs("seed=%d", run_seed));
    void'($urandom(run_seed));
  end

  for (genvar i = 0; i < CASES; i++) begin : gen_case
    tb_aq_mul_case #(
        .NAME       (NAMES[i]),
        .A_W        (A_WS[i]),
        .B_W        (B_WS[i]),
        .TERMS      (TERMS[i]),
        .NEGATE_BITS(NEGATES[i]),
        .DROP_W     (DROP_WS[i]),
        .OUT_W      (OUT_WS[i]),
        .SQUARE     (SQUARES[i])
    ) u_case (
        .clk   (clk),
        .done  (done[i]),
        .errors(errors[i])
    );
  end

  // ---------------------------------------------------------------------------
  // Watchdog
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > WATCHDOG_CYCLES) begin
      $fatal(1, "FAIL: aq_mul watchdog after %0d cycles", cycles);
    end
  end

  // ---------------------------------------------------------------------------
  // Result
  // ---------------------------------------------------------------------------
  initial begin
    wait (&done);
    total_errors = 0;
    for (int i = 0; i < CASES; i++) begin
      total_errors += errors[i];
    end
    if (total_errors != 0) begin
      $fatal(1, "FAIL: aq_mul, %0d errors, seed %0d", total_errors, run_seed);
    end
    $display("PASS: aq_mul, %0d shapes in %0d cycles, seed %0d", CASES, cycles, run_seed);
    $finish;
  end

endmodule
