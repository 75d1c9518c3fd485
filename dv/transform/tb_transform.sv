// =============================================================================
// tb_transform.sv  Self-checking testbench for aq_transform
// =============================================================================

module tb_transform #(
    parameter int N1        = 8,
    parameter int R5_DIGITS = 4
);
  import aq_pkg::*;

  // ---------------------------------------------------------------------------
  // Sizes and limits
  // ---------------------------------------------------------------------------
  localparam int POINTS = points_of(N1, R5_DIGITS);
  localparam int BEATS = POINTS / LANES;
  localparam int INDEX_W = $clog2(BEATS);
  localparam int WATCHDOG = 4 * POINTS + 1000;
  localparam int MAX_ERRORS = 20;
  localparam int RESET_LEN = 4;
  localparam int DRAIN_LEN = 64;

  // ---------------------------------------------------------------------------
  // Clock, reset and DUT
  // ---------------------------------------------------------------------------
  logic clk;
  logic rst_n = 1'b0;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  aq_xform_ctl_if ctl ();
  aq_lane_if #(.INDEX_W(INDEX_W)) in_lane ();
  aq_lane_if #(.INDEX_W(INDEX_W)) out_lane ();

  aq_transform #(
      .N1       (N1),
      .R5_DIGITS(R5_DIGITS)
  ) dut (
      .clk     (clk),
      .rst_n   (rst_n),
      .ctl     (ctl),
      .in_lane (in_lane),
      .out_lane(out_lane)
  );

  // ---------------------------------------------------------------------------
  // Run state
  // ---------------------------------------------------------------------------
  longint                  cycle;
  int                      errors = 0;
  int                      job_count = 0;
  int                      results_fd = 0;
  logic                    driver_waiting = 1'b0;
  logic                    out_of_reset = 1'b0;

  int                      started = 0;
  int                      retired = 0;
  longint                  last_progress = 0;

  int                      out_re                [POINTS];
  int                      out_im                [POINTS];
  bit                      seen                  [ BEATS];
  int                      out_count = 0;
  longint                  first_out = -1;
  longint                  last_out = -1;
  int                      in_job = -1;
  int                      in_count = 0;

  logic signed [EXP_W-1:0] exp_hold = '0;
  logic                    exp_valid = 1'b0;
  logic                    sat_hold = 1'b0;
  logic                    sat_valid = 1'b0;
  longint                  ready_due = -1;

  longint                  job_start             [    ];
  longint                  job_first_in          [    ];
  longint                  job_last_in           [    ];

  function automatic void fail(input string text);
    errors++;
    $display("ERROR cycle %0d: %s", cycle, text);
    if (errors >= MAX_ERRORS) begin
      $display("tb_transform: error limit reached");
      $fatal(1, "tb_transform: %0d errors", errors);
    end
  endfunction

  // xorshift64, so that stimulus does not depend on the simulator's generator
  longint unsigned random_state = 64'h9e37_79b9_7f4a_7c15;

  function automatic longint unsigned next_random();
    random_state ^= random_state << 13;
    random_state ^= random_state >> 7;
    random_state ^= random_state << 17;
    return random_state;
  endfunction

  function automatic int random_below(input int limit);
    return int'(next_random() % 64'(limit));
  endfunction

  // ---------------------------------------------------------------------------
  // Driver
  // ---------------------------------------------------------------------------
  int in_re[POINTS];
  int in_im[POINTS];

  // Inputs carry noise whenever they are not qualified by start or valid
  task automatic drive_idle();
    ctl.start     = 1'b0;
    ctl.in_shift  = SHIFT_W'(next_random());
    ctl.in_exp    = EXP_W'(next_random());
    in_lane.valid = 1'b0;
    in_lane.index = INDEX_W'(next_random());
    for (int lane = 0; lane < LANES; lane++) begin
      in_lane.re[lane] = DATA_W'(next_random());
      in_lane.im[lane] = DATA_W'(next_random());
    end
  endtask

  task automatic drive_beat(input int index);
    in_lane.valid = 1'b1;
    in_lane.index = INDEX_W'(index);
    for (int lane = 0; lane < LANES; lane++) begin
      in_lane.re[lane] = DATA_W'(in_re[index+lane*BEATS]);
      in_lane.im[lane] = DATA_W'(in_im[index+lane*BEATS]);
    end
  endtask

  // Reset events, counted from the start of the job
  localparam int RESET_NONE = 0;
  localparam int RESET_AFTER_INPUT_BEATS = 1;
  localparam int RESET_AFTER_LAST_INPUT = 2;
  localparam int RESET_AFTER_OUTPUT_BEATS = 3;

  function automatic bit reset_due(input int event_kind, input int count, input int sent,
                                   input int quiet, input int job);
    case (event_kind)
      RESET_AFTER_INPUT_BEATS:  return sent >= count;
      RESET_AFTER_LAST_INPUT:   return sent == BEATS && quiet >= count;
      RESET_AFTER_OUTPUT_BEATS: return out_count >= count || retired > job;
      default:                  return 1'b0;
    endcase
  endfunction

  task automatic apply_reset();
    rst_n = 1'b0;
    repeat (RESET_LEN) begin
      @(negedge clk);
      drive_idle();
    end
    rst_n = 1'b1;
  endtask

  initial begin : driver
    string vectors_path;
    string results_path;
    int    vectors_fd;
    int    file_points;
    int    in_shift;
    int    in_exp;
    int    bubble_permille;
    int    max_gap;
    int    start_delay;
    int    seed;
    int    reset_event;
    int    reset_count;
    int    header          [8];
    int    waited;
    int    gap;
    int    index;
    int    quiet;

    drive_idle();

    // Files
    if (!$value$plusargs("vectors=%s", vectors_path)) $fatal(1, "tb_transform: +vectors= missing");
    if (!$value$plusargs("results=%s", results_path)) $fatal(1, "tb_transform: +results= missing");
    vectors_fd = $fopen(vectors_path, "r");
    if (vectors_fd == 0) $fatal(1, "tb_transform: cannot open %s", vectors_path);
    results_fd = $fopen(results_path, "w");
    if (results_fd == 0) $fatal(1, "tb_transform: cannot open %s", results_path);
    if ($fscanf(vectors_fd, "%d %d", file_points, job_count) != 2)
      $fatal(1, "tb_transform: bad header in %s", vectors_path);
    if (file_points != POINTS)
      $fatal(1, "tb_transform: file has %0d points, build has %0d", file_points, POINTS);
    job_start    = new[job_count];
    job_first_in = new[job_count];
    job_last_in  = new[job_count];

    @(negedge clk);
    drive_idle();
    apply_reset();

    for (int job = 0; job < job_count; job++) begin
      foreach (header[field]) begin
        if ($fscanf(vectors_fd, "%d", header[field]) != 1)
          $fatal(1, "tb_transform: bad job header %0d", job);
      end
      in_shift        = header[0];
      in_exp          = header[1];
      bubble_permille = header[2];
      max_gap         = header[3];
      start_delay     = header[4];
      seed            = header[5];
      reset_event     = header[6];
      reset_count     = header[7];
      for (int point = 0; point < POINTS; point++) begin
        if ($fscanf(vectors_fd, "%d %d", in_re[point], in_im[point]) != 2)
          $fatal(1, "tb_transform: job %0d short at point %0d", job, point);
      end
      if (in_shift < -(1 << (SHIFT_W - 1)) || in_shift >= (1 << (SHIFT_W - 1)))
        $fatal(1, "tb_transform: job %0d in_shift %0d out of range", job, in_shift);
      if (in_exp < -(1 << (EXP_W - 1)) || in_exp >= (1 << (EXP_W - 1)))
        $fatal(1, "tb_transform: job %0d in_exp %0d out of range", job, in_exp);
      random_state = 64'(seed) ^ 64'h2545_f491_4f6c_dd1d;
      if (max_gap < 1) max_gap = 1;

      // Start as soon as ready once the delay has passed
      driver_waiting = 1'b1;
      waited = 0;
      forever begin
        @(negedge clk);
        drive_idle();
        if (ctl.ready && waited >= start_delay) break;
        waited++;
      end
      driver_waiting = 1'b0;
      ctl.start    = 1'b1;
      ctl.in_shift = SHIFT_W'(in_shift);
      ctl.in_exp   = EXP_W'(in_exp);

      // Beats in index order, bubbles in bursts of 1 to max_gap cycles
      index = 0;
      gap   = 0;
      quiet = 0;
      forever begin
        @(negedge clk);
        drive_idle();
        if (reset_due(reset_event, reset_count, index, quiet, job)) begin
          apply_reset();
          break;
        end
        if (index == BEATS) begin
          if (reset_event == RESET_NONE) break;
          quiet++;
        end else begin
          if (gap == 0 && random_below(1000) < bubble_permille) gap = 1 + random_below(max_gap);
          if (gap > 0) begin
            gap--;
          end else begin
            drive_beat(index);
            index++;
          end
        end
      end
    end

    // Drain
    @(negedge clk);
    drive_idle();
    driver_waiting = 1'b1;
    while (retired < job_count) begin
      @(negedge clk);
      drive_idle();
    end
    driver_waiting = 1'b0;
    repeat (DRAIN_LEN) begin
      @(negedge clk);
      drive_idle();
    end

    $fclose(vectors_fd);
    $fclose(results_fd);
    $display("tb_transform: %0d transforms, %0d errors", retired, errors);
    if (errors != 0) $fatal(1, "tb_transform: FAIL");
    $display("tb_transform: PASS");
    $finish;
  end

  // ---------------------------------------------------------------------------
  // Monitor
  // ---------------------------------------------------------------------------

  task automatic write_result(input int job, input bit aborted);
    $fwrite(results_fd, "X %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d\n", job, exp_hold,
            ctl.done_sat, job_start[job], job_first_in[job], job_last_in[job], first_out, last_out,
            cycle, aborted, in_count, out_count);
    for (int point = 0; point < POINTS; point++) begin
      $fwrite(results_fd, "%0d %0d\n", aborted ? 0 : out_re[point], aborted ? 0 : out_im[point]);
    end
  endtask

  // A reset closes the open transform without a result
  task automatic abort_open();
    if (started != retired) begin
      write_result(retired, 1'b1);
      retired = started;
    end
    in_job       = -1;
    out_count    = 0;
    first_out    = -1;
    last_out     = -1;
    exp_valid    = 1'b0;
    sat_valid    = 1'b0;
    ready_due    = -1;
    out_of_reset = 1'b0;
    foreach (seen[beat]) seen[beat] = 1'b0;
  endtask

  task automatic monitor_cycle();
    if (!rst_n) begin
      abort_open();
      last_progress = cycle;
    end else begin

      // Ready out of reset
      if (!out_of_reset) begin
        out_of_reset = 1'b1;
        if (!ctl.ready) fail("ready low after reset");
      end

      // Start
      if (ctl.start) begin
        if (!ctl.ready) fail("testbench started while ready low");
        if (started >= job_count) fail("testbench started an extra transform");
        else job_start[started] = cycle;
        if (in_job >= 0 && in_count != BEATS) fail("testbench started before all beats");
        in_job   = started;
        in_count = 0;
        started++;
        sat_valid = 1'b0;
        last_progress = cycle;
      end

      // Input beat
      if (in_lane.valid) begin
        if (in_job < 0 || in_count >= BEATS || ctl.start)
          fail("testbench beat outside a transform");
        else if (int'(in_lane.index) != in_count) fail("testbench beat out of order");
        else begin
          if (in_count == 0) job_first_in[in_job] = cycle;
          job_last_in[in_job] = cycle;
          in_count++;
        end
        last_progress = cycle;
      end

      // Done
      if (ctl.done) begin
        if (retired == started) begin
          fail("done outside a transform");
        end else begin
          if (out_count != BEATS)
            fail($sformatf("done after %0d of %0d out beats", out_count, BEATS));
          else if (last_out != cycle - 1)
            fail($sformatf("done %0d cycles after the last out beat", cycle - last_out));
          if (exp_valid && ctl.out_exp != exp_hold)
            fail($sformatf("out_exp %0d at done, %0d at first beat", ctl.out_exp, exp_hold));
          write_result(retired, 1'b0);
          retired++;
          sat_hold  = ctl.done_sat;
          sat_valid = !ctl.start;
          ready_due = ctl.start ? -1 : cycle + 1;
          out_count = 0;
          first_out = -1;
          last_out  = -1;
          foreach (seen[beat]) seen[beat] = 1'b0;
        end
        last_progress = cycle;
      end

      // Output beat
      if (out_lane.valid) begin
        if (retired == started) begin
          fail($sformatf("out beat index %0d outside a transform", out_lane.index));
        end else if (out_count >= BEATS) begin
          fail($sformatf("out beat index %0d beyond %0d beats", out_lane.index, BEATS));
        end else if (int'(out_lane.index) >= BEATS) begin
          fail($sformatf("out beat index %0d out of range", out_lane.index));
        end else if (seen[out_lane.index]) begin
          fail($sformatf("out beat index %0d repeated", out_lane.index));
        end else begin
          seen[out_lane.index] = 1'b1;
          for (int lane = 0; lane < LANES; lane++) begin
            out_re[int'(out_lane.index)+lane*BEATS] = int'($signed(out_lane.re[lane]));
            out_im[int'(out_lane.index)+lane*BEATS] = int'($signed(out_lane.im[lane]));
          end
          if (out_count == 0) begin
            first_out = cycle;
            exp_hold  = ctl.out_exp;
            exp_valid = 1'b1;
          end else if (ctl.out_exp != exp_hold) begin
            fail($sformatf("out_exp moved from %0d to %0d", exp_hold, ctl.out_exp));
          end
          last_out = cycle;
          out_count++;
        end
        last_progress = cycle;
      end else if (exp_valid && ctl.out_exp != exp_hold) begin
        fail($sformatf("out_exp moved from %0d to %0d between beats", exp_hold, ctl.out_exp));
        exp_hold = ctl.out_exp;
      end

      // Held status
      if (sat_valid && !ctl.start && !ctl.done && ctl.done_sat != sat_hold) begin
        fail("done_sat changed before the next start");
        sat_hold = ctl.done_sat;
      end
      if (cycle == ready_due && !ctl.start && !ctl.ready) fail("ready low in the cycle after done");

      // Watchdog
      if ((driver_waiting || started != retired) && cycle - last_progress > 64'(WATCHDOG)) begin
        $display("tb_transform: watchdog, %0d cycles without progress, %0d of %0d done", WATCHDOG,
                 retired, job_count);
        $fatal(1, "tb_transform: FAIL (hang)");
      end
      if (!driver_waiting && started == retired) last_progress = cycle;
    end
  endtask

  initial begin : monitor
    cycle = 0;
    forever begin
      @(posedge clk);
      monitor_cycle();
      cycle++;
    end
  end

  // ---------------------------------------------------------------------------
  // Protocol properties
  // ---------------------------------------------------------------------------
  done_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) ctl.done |=> !ctl.done);
  start_ready :
  assert property (@(posedge clk) disable iff (!rst_n) ctl.start |-> ctl.ready);
  start_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) ctl.start |=> !ctl.start);
  out_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    out_lane.valid |-> int'(out_lane.index) < BEATS);

endmodule
