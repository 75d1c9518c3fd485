// =============================================================================
// tb_aq_ram_asap7.sv  Tiled ASAP7 RAM testbench top
// =============================================================================

module tb_aq_ram_asap7;

  typedef struct packed {
    bit one_port;
    int depth;
    int width;
    int read_latency;
  } ram_case_t;

  // Sizes of the builds' arrays, plus uneven tilings, then the read latencies
  // of the single-port wrapper
  localparam int CASES = 12;
  localparam ram_case_t RAMS[CASES] = '{
      '{1'b1, 40000, 64, 1},
      '{1'b1, 16000, 32, 1},
      '{1'b1, 1000, 32, 1},
      '{1'b1, 300, 80, 1},
      '{1'b0, 1000, 40, 1},
      '{1'b0, 7000, 30, 1},
      '{1'b0, 320, 64, 1},
      '{1'b0, 100, 70, 1},
      '{1'b1, 40000, 64, 3},
      '{1'b1, 9000, 40, 2},
      '{1'b1, 9000, 40, 3},
      '{1'b1, 300, 80, 3}
  };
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
        .CASE        (i),
        .ONE_PORT    (RAMS[i].one_port),
        .DEPTH       (RAMS[i].depth),
        .WIDTH       (RAMS[i].width),
        .READ_LATENCY(RAMS[i].read_latency),
        .CYCLES      (CYCLES),
        .SEED        (31 + 7 * i)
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
      $display("case %0d: %0s %0d x %0d, read latency %0d, %0d reads compared, %0d errors", i,
               RAMS[i].one_port ? "single-port" : "1R1W", RAMS[i].depth, RAMS[i].width,
               RAMS[i].read_latency, compared[i], errors[i]);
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
