// =============================================================================
// aq_xf_kernels_tb.sv  Testbench top for the transform kernels
// =============================================================================

module aq_xf_kernels_tb;

  localparam int HARNESSES = 7;
  localparam longint MAX_CYCLES = 400000;

  logic clk;
  logic [HARNESSES-1:0] finished;
  int errors[HARNESSES];
  longint cycles;

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // ---------------------------------------------------------------------------
  // Kernels
  // ---------------------------------------------------------------------------
  aq_xf_kernel_harness #(
      .NAME    ("r5_25"),
      .KIND    (0),
      .N2      (25),
      .POINTS  (5),
      .TWIDDLES(4),
      .TW_W    (5)
  ) u_r5_25 (
      .clk     (clk),
      .finished(finished[0]),
      .errors  (errors[0])
  );

  aq_xf_kernel_harness #(
      .NAME    ("r5_125"),
      .KIND    (0),
      .N2      (125),
      .POINTS  (5),
      .TWIDDLES(4),
      .TW_W    (7)
  ) u_r5_125 (
      .clk     (clk),
      .finished(finished[1]),
      .errors  (errors[1])
  );

  aq_xf_kernel_harness #(
      .NAME    ("r5_625"),
      .KIND    (0),
      .N2      (625),
      .POINTS  (5),
      .TWIDDLES(4),
      .TW_W    (10)
  ) u_r5_625 (
      .clk     (clk),
      .finished(finished[2]),
      .errors  (errors[2])
  );

  aq_xf_kernel_harness #(
      .NAME    ("p8"),
      .KIND    (1),
      .POINTS  (8),
      .TWIDDLES(0),
      .TW_W    (1)
  ) u_p8 (
      .clk     (clk),
      .finished(finished[3]),
      .errors  (errors[3])
  );

  aq_xf_kernel_harness #(
      .NAME    ("p16"),
      .KIND    (2),
      .POINTS  (16),
      .TWIDDLES(0),
      .TW_W    (1)
  ) u_p16 (
      .clk     (clk),
      .finished(finished[4]),
      .errors  (errors[4])
  );

  aq_xf_kernel_harness #(
      .NAME    ("p2"),
      .KIND    (3),
      .POINTS  (4),
      .TWIDDLES(2),
      .TW_W    (5)
  ) u_p2 (
      .clk     (clk),
      .finished(finished[5]),
      .errors  (errors[5])
  );

  aq_xf_unit_harness u_units (
      .clk     (clk),
      .finished(finished[6]),
      .errors  (errors[6])
  );

  // ---------------------------------------------------------------------------
  // End of test and watchdog
  // ---------------------------------------------------------------------------
  initial begin
    int total;
    cycles = 0;
    forever begin
      @(posedge clk);
      cycles++;
      if (&finished) begin
        total = 0;
        for (int h = 0; h < HARNESSES; h++) total += errors[h];
        if (total != 0) begin
          $fatal(1, "kernel protocol and unit checks failed: %0d errors", total);
        end
        $display("kernel protocol and unit checks passed after %0d cycles", cycles);
        $finish;
      end
      if (cycles >= MAX_CYCLES) begin
        $fatal(1, "watchdog: simulation still running after %0d cycles", cycles);
      end
    end
  end

endmodule
