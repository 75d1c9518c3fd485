// =============================================================================
// tb_aq_fifo.sv  aq_fifo testbench top
// =============================================================================

module tb_aq_fifo;

  localparam int CASES = 5;
  localparam int DEPTHS[CASES] = '{1, 2, 3, 4, 7};
  localparam int WATCHDOG_CYCLES = 20000;

  logic             clk = 1'b0;
  logic [CASES-1:0] done;
  int               errors       [CASES];
  int               cycles = 0;
  int               total_errors;

  always #5 clk = !clk;

  for (genvar i = 0; i < CASES; i++) begin : gen_case
    tb_aq_fifo_case #(
        .CASE (i),
        .DEPTH(DEPTHS[i]),
        .SEED (17 + 101 * i)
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
      $fatal(1, "FAIL: aq_fifo watchdog after %0d cycles", cycles);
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
      $fatal(1, "FAIL: aq_fifo, %0d errors", total_errors);
    end
    $display("PASS: aq_fifo, %0d cases in %0d cycles", CASES, cycles);
    $finish;
  end

endmodule
