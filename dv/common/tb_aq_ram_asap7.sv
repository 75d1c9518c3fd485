// =============================================================================
// tb_aq_ram_asap7.sv  Tiled ASAP7 RAM testbench top
// =============================================================================

module tb_aq_ram_asap7;

  // Sizes of the builds' arrays, plus uneven tilings
  localparam int CASES = 8;
  localparam bit ONE_PORT[CASES] = '{1'b1, 1'b1, 1'b1, 1'b1, 1'b0, 1'b0, 1'b0, 1'b0};
  localparam int DEPTHS[CASES] = '{40000, 16000, 1000, 300, 1000, 7000, 320, 100};
  localparam int WIDTHS[CASES] = '{64, 32, 32, 80, 40, 30, 64, 70};
  localparam int CYCLES = 40000;
  localparam int WATCHDOG_CYCLES = CYCLES + 100;

  logic             clk = 1'b0;
  logic [CASES-1:0] done;
  int               errors       [CASES];
  int               compared     [CASES];
  int               cycles = 0;
  int               total_errors;

  always #5 clk = !clk;

  for (genvar i = 0; i < CASES; i++) begin : gen_case
    tb_aq_ram_asap7_case #(
        .CASE    (i),
        .ONE_PORT(ONE_PORT[i]),
        .DEPTH   (DEPTHS[i]),
        .WIDTH   (WIDTHS[i]),
        .CYCLES  (CYCLES),
        .SEED    (31 + 7 * i)
    ) u_case (
        .clk     (clk),
        .done    (done[i]),
        .errors  (errors[i]),
        .compared(compared[i])
    );
  end

  // ---------------------------------------------------------------------------
  // Watchdog
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > WATCHDOG_CYCLES) begin
      $fatal(1, "FAIL: aq_ram_asap7 watchdog after %0d cycles", cycles);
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
      $display("case %0d: %0s %0d x %0d, %0d reads compared, %0d errors", i,
               ONE_PORT[i] ? "single-port" : "1R1W", DEPTHS[i], WIDTHS[i], compared[i], errors[i]);
      if (compared[i] < CYCLES / 4) begin
        $display("ERROR: case %0d compared only %0d reads", i, compared[i]);
        total_errors++;
      end
    end
    if (total_errors != 0) begin
      $fatal(1, "FAIL: aq_ram_asap7, %0d errors", total_errors);
    end
    $display("PASS: aq_ram_asap7, %0d cases in %0d cycles", CASES, cycles);
    $finish;
  end

endmodule
