// =============================================================================
// tb_aq_store_sat.sv  Spectrum store saturation testbench top
// =============================================================================

module tb_aq_store_sat;

  localparam int WATCHDOG_CYCLES = 2_000_000;

  logic       clk = 1'b0;
  logic [1:0] done;
  int         errors     [2];
  int         cycles = 0;

  always #5 clk = !clk;

  tb_aq_store_sat_case #(
      .WIDEBAND(1'b0),
      .SEED    (11),
      .NAME    ("narrowband")
  ) u_narrowband (
      .clk   (clk),
      .done  (done[0]),
      .errors(errors[0])
  );

  tb_aq_store_sat_case #(
      .WIDEBAND(1'b1),
      .SEED    (23),
      .NAME    ("wideband")
  ) u_wideband (
      .clk   (clk),
      .done  (done[1]),
      .errors(errors[1])
  );

  // ---------------------------------------------------------------------------
  // Watchdog
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > WATCHDOG_CYCLES) begin
      $fatal(1, "FAIL: store saturation watchdog after %0d cycles", cycles);
    end
  end

  // ---------------------------------------------------------------------------
  // Result
  // ---------------------------------------------------------------------------
  initial begin
    wait (&done);
    if (errors[0] + errors[1] != 0) begin
      $fatal(1, "FAIL: store saturation, %0d errors", errors[0] + errors[1]);
    end
    $display("PASS: store saturation in %0d cycles", cycles);
    $finish;
  end

endmodule
