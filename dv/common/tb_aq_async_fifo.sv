// =============================================================================
// tb_aq_async_fifo.sv  aq_async_fifo testbench top
// =============================================================================

module tb_aq_async_fifo;

  localparam int CASES = 4;

  // Address width, write and read half periods in ps, seed
  localparam int ADDR_WS[CASES] = '{2, 3, 1, 2};
  localparam int WR_HALVES[CASES] = '{1700, 3100, 2000, 500};
  localparam int RD_HALVES[CASES] = '{2900, 1300, 2130, 4700};

  logic [CASES-1:0] done;
  int               errors       [CASES];
  int               total_errors;

  for (genvar i = 0; i < CASES; i++) begin : gen_case
    tb_aq_async_fifo_case #(
        .CASE   (i),
        .ADDR_W (ADDR_WS[i]),
        .WR_HALF(WR_HALVES[i]),
        .RD_HALF(RD_HALVES[i]),
        .SEED   (3 + 7919 * i)
    ) u_case (
        .done  (done[i]),
        .errors(errors[i])
    );
  end

  initial begin
    wait (&done);
    total_errors = 0;
    for (int i = 0; i < CASES; i++) begin
      total_errors += errors[i];
    end
    if (total_errors != 0) begin
      $fatal(1, "FAIL: aq_async_fifo, %0d errors", total_errors);
    end
    $display("PASS: aq_async_fifo, %0d cases", CASES);
    $finish;
  end

endmodule
