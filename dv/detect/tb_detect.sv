// =============================================================================
// tb_detect.sv  Self-checking testbench for aq_detect
// =============================================================================

module tb_detect #(
    parameter bit WIDEBAND  = 1'b0,
    parameter int R5_DIGITS = 2
);
  import aq_pkg::*;

  // ---------------------------------------------------------------------------
  // Sizes and limits
  // ---------------------------------------------------------------------------
  localparam int POINTS = points_of(n1_of(WIDEBAND), R5_DIGITS);
  localparam int BEATS = POINTS / LANES;
  localparam int INDEX_W = $clog2(BEATS);
  localparam int WATCHDOG = 4 * BEATS + 4000;
  localparam int MAX_ERRORS = 20;
  localparam int RESET_LEN = 4;
  localparam int READY_WAIT = 8;

  // ---------------------------------------------------------------------------
  // Clock, reset and DUT
  // ---------------------------------------------------------------------------
  logic clk;
  logic rst_n = 1'b0;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  aq_detect_ctl_if ctl ();
  aq_xform_ctl_if xf ();
  aq_lane_if #(.INDEX_W(INDEX_W)) lane ();

  aq_detect #(
      .WIDEBAND (WIDEBAND),
      .R5_DIGITS(R5_DIGITS)
  ) dut (
      .clk  (clk),
      .rst_n(rst_n),
      .ctl  (ctl),
      .xf   (xf),
      .lane (lane)
  );

  // ---------------------------------------------------------------------------
  // Run state
  // ---------------------------------------------------------------------------
  longint cycle = 0;
  longint last_progress = 0;
  int     errors = 0;
  int     results_fd = 0;
  logic   pending_done = 1'b0;
  logic   pending_sat = 1'b0;
  logic   finish_seen = 1'b0;
  logic   holding = 1'b0;
  longint done_cycle = -1;
  longint ready_worst = 0;
  logic   ready_timing = 1'b0;
  logic   start_now = 1'b0;

  function automatic void fail(input string text);
    errors++;
    $display("ERROR cycle %0d: %s", cycle, text);
    if (errors >= MAX_ERRORS) $fatal(1, "tb_detect: %0d errors", errors);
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
  int point_re[POINTS];
  int point_im[POINTS];
  int order[BEATS];

  // Unqualified inputs carry noise
  task automatic drive_idle();
    ctl.job_start     = 1'b0;
    ctl.job_finish    = 1'b0;
    ctl.context_valid = 1'b0;
    ctl.ratio         = RATIO_W'(next_random());
    ctl.doppler_cell  = CELL_W'(next_random());
    ctl.acc_slot      = ACC_SLOT_W'(next_random());
    ctl.first_block   = 1'(next_random());
    ctl.last_block    = 1'(next_random());
    xf.start          = 1'b0;
    xf.ready          = 1'b1;
    xf.in_shift       = SHIFT_W'(next_random());
    xf.in_exp         = EXP_W'(next_random());
    xf.done           = pending_done;
    xf.done_sat       = pending_done ? pending_sat : 1'(next_random());
    pending_done      = 1'b0;
    lane.valid        = 1'b0;
    lane.index        = INDEX_W'(next_random());
    for (int lane_number = 0; lane_number < LANES; lane_number++) begin
      lane.re[lane_number] = DATA_W'(next_random());
      lane.im[lane_number] = DATA_W'(next_random());
    end
  endtask

  task automatic drive_beat(input int index);
    lane.valid = 1'b1;
    lane.index = INDEX_W'(index);
    for (int lane_number = 0; lane_number < LANES; lane_number++) begin
      lane.re[lane_number] = DATA_W'(point_re[index+lane_number*BEATS]);
      lane.im[lane_number] = DATA_W'(point_im[index+lane_number*BEATS]);
    end
  endtask

  task automatic tick();
    @(negedge clk);
    drive_idle();
  endtask

  task automatic write_result(input int job, input longint latency);
    $fwrite(results_fd, "R %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d\n", job, latency,
            ctl.power_exp, ctl.peak_mant, ctl.peak_index, ctl.peak_cell, ctl.second_mant,
            ctl.second_index, ctl.floor_mant, ctl.detected, ctl.saturated, ctl.zero_power,
            ready_worst);
  endtask

  initial begin : driver
    string                vectors_path;
    string                results_path;
    int                   vectors_fd;
    int                   file_points;
    int                   job_count;
    int                   job_number;
    int                   ratio;
    int                   transform_count;
    int                   mode;
    int                   finish_delay;
    int                   hold_cycles;
    int                   kind;
    int                   doppler_cell;
    int                   acc_slot;
    int                   first_block;
    int                   last_block;
    int                   out_exp;
    int                   done_sat;
    int                   start_delay;
    int                   beat_delay;
    int                   bubble_permille;
    int                   order_kind;
    longint               seed;
    int                   waited;
    int                   swap;
    int                   held;
    longint               finish_cycle;
    logic   [POWER_W-1:0] peak_seen;
    logic   [POWER_W-1:0] floor_seen;

    drive_idle();

    // Files
    if (!$value$plusargs("vectors=%s", vectors_path)) $fatal(1, "tb_detect: +vectors= missing");
    if (!$value$plusargs("results=%s", results_path)) $fatal(1, "tb_detect: +results= missing");
    vectors_fd = $fopen(vectors_path, "r");
    if (vectors_fd == 0) $fatal(1, "tb_detect: cannot open %s", vectors_path);
    results_fd = $fopen(results_path, "w");
    if (results_fd == 0) $fatal(1, "tb_detect: cannot open %s", results_path);
    if ($fscanf(vectors_fd, "%d %d", file_points, job_count) != 2)
      $fatal(1, "tb_detect: bad header in %s", vectors_path);
    if (file_points != POINTS)
      $fatal(1, "tb_detect: file has %0d points, build has %0d", file_points, POINTS);

    // Reset
    repeat (RESET_LEN) tick();
    rst_n  = 1'b1;
    waited = 0;
    while (!ctl.ready) begin
      tick();
      if (++waited > READY_WAIT) $fatal(1, "tb_detect: ready low after reset");
    end

    for (int job = 0; job < job_count; job++) begin
      if ($fscanf(
              vectors_fd,
              " J %d %d %d %d %d %d",
              job_number,
              ratio,
              transform_count,
              mode,
              finish_delay,
              hold_cycles
          ) != 6)
        $fatal(1, "tb_detect: bad job header %0d", job);
      if (job_number != job) $fatal(1, "tb_detect: job %0d out of order", job_number);

      // Job start, in the current cycle right after a reset
      if (!start_now) tick();
      start_now     = 1'b0;
      ctl.job_start = 1'b1;
      ctl.ratio     = RATIO_W'(ratio);
      last_progress = cycle;

      for (int item = 0; item < transform_count; item++) begin
        if ($fscanf(
                vectors_fd,
                " T %d %d %d %d %d %d %d %d %d %d %d %d",
                kind,
                doppler_cell,
                acc_slot,
                first_block,
                last_block,
                out_exp,
                done_sat,
                start_delay,
                beat_delay,
                bubble_permille,
                order_kind,
                seed
            ) != 12)
          $fatal(1, "tb_detect: job %0d bad transform header %0d", job, item);
        for (int point = 0; point < POINTS; point++) begin
          if ($fscanf(vectors_fd, "%d %d", point_re[point], point_im[point]) != 2)
            $fatal(1, "tb_detect: job %0d transform %0d short at point %0d", job, item, point);
        end
        random_state = 64'(seed) ^ 64'h2545_f491_4f6c_dd1d;

        // Beat order: shuffled (0), ascending (1) or descending (2), as the last pass
        // of the transform may give any order
        for (int index = 0; index < BEATS; index++) begin
          order[index] = (order_kind == 2) ? BEATS - 1 - index : index;
        end
        if (order_kind == 0) begin
          for (int index = BEATS - 1; index > 0; index--) begin
            swap = random_below(index + 1);
            {order[index], order[swap]} = {order[swap], order[index]};
          end
        end

        // Start once detect is ready, except for transforms of other kinds
        waited = 0;
        tick();
        while (!((kind == 0 || ctl.ready) && waited >= start_delay)) begin
          tick();
          waited++;
        end
        xf.start = 1'b1;
        if (kind != 0) begin
          ctl.context_valid = 1'b1;
          ctl.doppler_cell  = CELL_W'(doppler_cell);
          ctl.acc_slot      = ACC_SLOT_W'(acc_slot);
          ctl.first_block   = 1'(first_block);
          ctl.last_block    = 1'(last_block);
        end
        last_progress = cycle;
        repeat (beat_delay) tick();

        // Beats with bubbles; out_exp changes at the first beat
        for (int beat = 0; beat < BEATS; beat++) begin
          tick();
          while (random_below(1000) < bubble_permille) tick();
          if (beat == 0) xf.out_exp = EXP_W'(out_exp);
          drive_beat(order[beat]);
          last_progress = cycle;

          // Reset in the middle of the job's last transform
          if (mode == 2 && item == transform_count - 1 && beat == BEATS / 2) begin
            tick();
            rst_n = 1'b0;
            repeat (RESET_LEN) tick();
            rst_n = 1'b1;
            break;
          end
        end
        if (mode != 2 || item != transform_count - 1) begin
          pending_done = 1'b1;
          pending_sat  = 1'(done_sat);
        end
        ready_timing = kind != 0;
      end

      if (mode == 0) begin
        // Finish, then wait for the result
        tick();
        repeat (finish_delay) tick();
        ctl.job_finish = 1'b1;
        finish_cycle   = cycle;
        tick();
        while (!ctl.result_valid) tick();
        last_progress = cycle;
        write_result(job, cycle - finish_cycle);
        peak_seen = ctl.peak_mant;
        floor_seen = ctl.floor_mant;
        held = 0;
        while (held < hold_cycles) begin
          tick();
          held++;
          if (ctl.peak_mant != peak_seen || ctl.floor_mant != floor_seen)
            fail("result moved while held");
        end
      end else if (mode == 1) begin
        // Abandoned job: the next job_start comes finish_delay clocks after the last beat
        repeat (finish_delay) tick();
        $fwrite(results_fd, "A %0d\n", job);
      end else begin
        // Reset: ready in the first cycle after it, and the next job starts there
        if (!ctl.ready) fail("ready low in the first cycle after reset");
        start_now = 1'b1;
        $fwrite(results_fd, "A %0d\n", job);
      end
    end

    tick();
    repeat (16) tick();
    $fclose(vectors_fd);
    $fclose(results_fd);
    $display("tb_detect: %0d jobs, %0d errors", job_count, errors);
    if (errors != 0) $fatal(1, "tb_detect: FAIL");
    $display("tb_detect: PASS");
    $finish;
  end

  // ---------------------------------------------------------------------------
  // Monitor
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n) begin
      if (ctl.job_start) begin
        holding     <= 1'b0;
        finish_seen <= 1'b0;
        ready_worst <= 0;
      end
      if (ctl.job_finish) finish_seen <= 1'b1;
      if (ctl.result_valid && !finish_seen && !ctl.job_finish)
        fail("result_valid before job_finish");
      if (ctl.result_valid && !ctl.job_start) holding <= 1'b1;
      if (holding && !ctl.job_start && !ctl.result_valid)
        fail("result_valid dropped before job_start");
      if (ctl.context_valid && !ctl.ready) fail("testbench gave a context while ready low");

      // Done to ready, for correlation transforms
      if (xf.done && ready_timing) done_cycle <= cycle;
      if (done_cycle >= 0 && ctl.ready) begin
        if (cycle - done_cycle > ready_worst) ready_worst <= cycle - done_cycle;
        done_cycle <= -1;
      end
      if (ctl.job_finish || ctl.job_start) done_cycle <= -1;

      if (cycle - last_progress > 64'(WATCHDOG)) begin
        $display("tb_detect: watchdog, %0d cycles without progress", WATCHDOG);
        $fatal(1, "tb_detect: FAIL (hang)");
      end
    end
  end

endmodule
