// =============================================================================
// aq_seq_job_prove.sv  Proof harness for job order and completion
// =============================================================================

module aq_seq_job_prove
  import aq_pkg::*;
#(
    parameter int DELAY       = 2,
    parameter int BOUND       = 48,
    parameter bit CHECK_BOUND = 1'b1
) (
    input logic clk,

    // host choices
    input logic                    offer,
    input logic [             1:0] status_pick,
    input logic [RING_INDEX_W-1:0] desc_index_pick,
    input logic [   JOB_TAG_W-1:0] tag_pick,
    input logic [     EPOCH_W-1:0] start_epoch_pick,
    input logic [    BLOCKS_W-1:0] blocks_pick,
    input logic [     PHASE_W-1:0] centre_pick,
    input logic [     RATIO_W-1:0] ratio_pick,
    input logic                    chip_buffer_pick,
    input logic                    rec_ready,
    input logic                    abort_request,

    // capture choices
    input logic               epoch_valid,
    input logic [EPOCH_W-1:0] newest_epoch,
    input logic [EPOCH_W-1:0] oldest_epoch,
    input logic [EPOCH_W-1:0] current_epoch,
    input logic               capture_running,
    input logic               capture_gap,

    // slot, loop and detect choices
    input logic                      cover_done_pick,
    input logic        [        3:0] covered_pick,
    input logic                      final_pick,
    input logic                      finish_pick,
    input logic                      release_pick,
    input logic                      loop_saturated,
    input logic                      result_pick,
    input logic        [POWER_W-1:0] peak_mant,
    input logic        [  POS_W-1:0] peak_index,
    input logic        [ CELL_W-1:0] peak_cell,
    input logic        [POWER_W-1:0] second_mant,
    input logic        [  POS_W-1:0] second_index,
    input logic        [POWER_W-1:0] floor_mant,
    input logic signed [  EXP_W-1:0] power_exp,
    input logic                      detected,
    input logic                      detect_saturated,
    input logic                      zero_power
);

  localparam int AGE_W = 8;

  // ---------------------------------------------------------------------------
  // Reset
  // ---------------------------------------------------------------------------
  logic first = 1'b1;
  logic rst_n;

  always_ff @(posedge clk) first <= 1'b0;
  assign rst_n = !first;

  // ---------------------------------------------------------------------------
  // Design
  // ---------------------------------------------------------------------------
  logic                                       job_valid;
  logic                                       job_ready;
  status_e                                    job_status;
  logic    [       SEQ_W-1:0]                 job_seq;
  logic    [RING_INDEX_W-1:0]                 job_desc_index;
  logic    [   JOB_TAG_W-1:0]                 job_tag;
  logic    [     EPOCH_W-1:0]                 job_start_epoch;
  logic    [    BLOCKS_W-1:0]                 job_blocks;
  logic    [     PHASE_W-1:0]                 job_centre_freq;
  logic    [     RATIO_W-1:0]                 job_ratio;
  logic                                       job_chip_buffer;
  logic                                       job_chip_release;
  logic                                       rec_valid;
  logic    [RECORD_WORDS-1:0][AXI_DATA_W-1:0] rec_data;
  logic                                       abort_dropped;
  logic                                       abort_taken;
  logic    [       SEQ_W-1:0]                 abort_seq;
  logic                                       busy;
  logic    [       SEQ_W-1:0]                 current_seq;
  logic                                       pin_valid;
  logic    [     EPOCH_W-1:0]                 pin_epoch;
  logic                                       detect_job_start;
  logic    [     RATIO_W-1:0]                 detect_ratio;
  logic                                       detect_job_finish;
  logic                                       detect_result_valid;
  logic                                       tag_flush;
  logic                                       cover_start;
  logic    [     EPOCH_W-1:0]                 cover_epoch;
  logic    [             2:0]                 cover_length;
  logic                                       setup_busy;
  logic                                       setup_done;
  logic                                       go;
  logic                                       halt;
  logic    [    BLOCKS_W-1:0]                 blocks;
  logic    [     EPOCH_W-1:0]                 start_epoch;
  logic    [     PHASE_W-1:0]                 centre_freq;
  logic                                       chip_buffer;
  logic                                       loop_finished;
  logic                                       loop_final_started;
  logic                                       loop_final_firing;
  logic                                       loop_chip_release;

  aq_seq_job #(
      .WIDEBAND(1'b1)
  ) u_job (
      .clk                (clk),
      .rst_n              (rst_n),
      .job_valid          (job_valid),
      .job_ready          (job_ready),
      .job_status         (job_status),
      .job_seq            (job_seq),
      .job_desc_index     (job_desc_index),
      .job_tag            (job_tag),
      .job_start_epoch    (job_start_epoch),
      .job_blocks         (job_blocks),
      .job_centre_freq    (job_centre_freq),
      .job_ratio          (job_ratio),
      .job_chip_buffer    (job_chip_buffer),
      .job_chip_release   (job_chip_release),
      .rec_valid          (rec_valid),
      .rec_ready          (rec_ready),
      .rec_data           (rec_data),
      .abort_request      (abort_request),
      .abort_dropped      (abort_dropped),
      .abort_taken        (abort_taken),
      .abort_seq          (abort_seq),
      .busy               (busy),
      .current_seq        (current_seq),
      .epoch_valid        (epoch_valid),
      .newest_epoch       (newest_epoch),
      .oldest_epoch       (oldest_epoch),
      .current_epoch      (current_epoch),
      .capture_running    (capture_running),
      .capture_gap        (capture_gap),
      .pin_valid          (pin_valid),
      .pin_epoch          (pin_epoch),
      .detect_job_start   (detect_job_start),
      .detect_ratio       (detect_ratio),
      .detect_job_finish  (detect_job_finish),
      .detect_result_valid(detect_result_valid),
      .detect_peak_mant   (peak_mant),
      .detect_peak_index  (peak_index),
      .detect_peak_cell   (peak_cell),
      .detect_second_mant (second_mant),
      .detect_second_index(second_index),
      .detect_floor_mant  (floor_mant),
      .detect_power_exp   (power_exp),
      .detect_detected    (detected),
      .detect_saturated   (detect_saturated),
      .detect_zero_power  (zero_power),
      .tag_flush          (tag_flush),
      .cover_start        (cover_start),
      .cover_epoch        (cover_epoch),
      .cover_length       (cover_length),
      .setup_busy         (setup_busy),
      .setup_done         (setup_done),
      .group_covered      (covered_pick),
      .go                 (go),
      .halt               (halt),
      .blocks             (blocks),
      .start_epoch        (start_epoch),
      .centre_freq        (centre_freq),
      .chip_buffer        (chip_buffer),
      .loop_finished      (loop_finished),
      .loop_saturated     (loop_saturated),
      .loop_final_started (loop_final_started),
      .loop_final_firing  (loop_final_firing),
      .loop_chip_release  (loop_chip_release)
  );

  // ---------------------------------------------------------------------------
  // Host: jobs numbered in offer order, held until taken
  // ---------------------------------------------------------------------------
  logic [SEQ_W-1:0] jobs_taken;
  logic             job_fire;
  logic             rec_fire;

  assign job_fire = job_valid && job_ready;
  assign rec_fire = rec_valid && rec_ready;
  assign job_seq  = jobs_taken;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      job_valid  <= 1'b0;
      jobs_taken <= '0;
    end else begin
      if (job_fire) begin
        job_valid  <= 1'b0;
        jobs_taken <= jobs_taken + 1'b1;
      end else if (!job_valid && offer) begin
        job_valid       <= 1'b1;
        job_status      <= status_e'(8'(status_pick));
        job_desc_index  <= desc_index_pick;
        job_tag         <= tag_pick;
        job_start_epoch <= start_epoch_pick;
        job_blocks      <= blocks_pick;
        job_centre_freq <= centre_pick;
        job_ratio       <= ratio_pick;
        job_chip_buffer <= chip_buffer_pick;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Slot tags: a cover setup finishes within DELAY cycles
  // ---------------------------------------------------------------------------
  logic             cover_pending;
  logic [AGE_W-1:0] cover_age;

  assign setup_busy = cover_pending;
  assign setup_done = cover_pending && cover_done_pick;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cover_pending <= 1'b0;
      cover_age     <= '0;
    end else if (cover_start) begin
      cover_pending <= 1'b1;
      cover_age     <= '0;
    end else if (setup_done) begin
      cover_pending <= 1'b0;
    end else if (cover_pending) begin
      cover_age <= cover_age + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Search loop: the final transform starts within DELAY cycles unless halted,
  // and the loop finishes within DELAY cycles after that or after a halt
  // ---------------------------------------------------------------------------
  logic             loop_running;
  logic             loop_halted;
  logic             final_started;
  logic             released;
  logic [AGE_W-1:0] loop_age;

  assign loop_final_started = final_started;
  assign loop_final_firing  = loop_running && !final_started && !loop_halted && !halt && final_pick;
  assign loop_finished      = loop_running && (final_started || loop_halted) && finish_pick;
  assign loop_chip_release  = loop_running && !released && release_pick;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      loop_running  <= 1'b0;
      loop_halted   <= 1'b0;
      final_started <= 1'b0;
      released      <= 1'b0;
      loop_age      <= '0;
    end else begin
      if (go) begin
        loop_running <= 1'b1;
        loop_halted  <= 1'b0;
        released     <= 1'b0;
        loop_age     <= '0;
      end else if (loop_finished) begin
        loop_running  <= 1'b0;
        final_started <= 1'b0;
      end else if (loop_running) begin
        if (loop_final_firing) begin
          final_started <= 1'b1;
          loop_age      <= '0;
        end else if (halt && !loop_halted && !final_started) begin
          loop_halted <= 1'b1;
          loop_age    <= '0;
        end else begin
          loop_age <= loop_age + 1'b1;
        end
      end
      if (loop_chip_release) released <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Detect: results within DELAY cycles of the finish, held until the next job
  // ---------------------------------------------------------------------------
  logic             finish_pending;
  logic [AGE_W-1:0] result_age;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      detect_result_valid <= 1'b0;
      finish_pending      <= 1'b0;
      result_age          <= '0;
    end else begin
      if (detect_job_start) detect_result_valid <= 1'b0;
      if (detect_job_finish) begin
        finish_pending <= 1'b1;
        result_age     <= '0;
      end else if (finish_pending) begin
        result_age <= result_age + 1'b1;
        if (result_pick) begin
          finish_pending      <= 1'b0;
          detect_result_valid <= 1'b1;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Capture and host pacing
  // ---------------------------------------------------------------------------
  logic [  AGE_W-1:0] pin_age;
  logic [  AGE_W-1:0] record_age;
  logic [EPOCH_W-1:0] newest_minus_current;

  assign newest_minus_current = newest_epoch - current_epoch;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pin_age    <= '0;
      record_age <= '0;
    end else begin
      pin_age    <= pin_valid ? pin_age + 1'b1 : '0;
      record_age <= (rec_valid && !rec_ready) ? record_age + 1'b1 : '0;
    end
  end

  // Every wait ends within DELAY cycles: capture stops once a pin has been up
  // for DELAY cycles past the settle time, so a waiting job always resolves.
  always_comb begin
    assume (status_pick != 2'd0 || (blocks_pick != '0 && blocks_pick <= 7'd15));
    if (cover_pending && cover_age >= AGE_W'(DELAY)) assume (cover_done_pick);
    if (loop_running && !final_started && !loop_halted && !halt && loop_age >= AGE_W'(DELAY)) begin
      assume (final_pick);
    end
    if (loop_running && (final_started || loop_halted) && loop_age >= AGE_W'(DELAY)) begin
      assume (finish_pick);
    end
    if (finish_pending && result_age >= AGE_W'(DELAY)) assume (result_pick);
    if (pin_age >= AGE_W'(DELAY + 8)) assume (!capture_running);
    if (rec_valid && record_age >= AGE_W'(DELAY)) assume (rec_ready);
    if (epoch_valid) assume (newest_minus_current[EPOCH_W-1]);
  end

  // ---------------------------------------------------------------------------
  // Reference: one outstanding job, its record and its abort
  // ---------------------------------------------------------------------------
  logic                                       outstanding;
  logic    [       SEQ_W-1:0]                 out_seq;
  status_e                                    out_status;
  logic    [       SEQ_W-1:0]                 records_out;
  logic    [       AGE_W-1:0]                 age;
  logic                                       aborted;
  logic    [             1:0]                 releases;
  logic                                       abort_asked;
  logic                                       held;
  logic    [RECORD_WORDS-1:0][AXI_DATA_W-1:0] held_data;
  status_e                                    rec_status;
  logic    [       SEQ_W-1:0]                 rec_seq;

  // Design states seen by the abstract units, by their encodings in the
  // order of the state type, because the frontend cannot name them here.
  localparam logic [3:0] STATE_COVER = 4'd2;
  localparam logic [3:0] STATE_SETTLE = 4'd5;
  localparam logic [3:0] STATE_RUN = 4'd8;
  localparam logic [3:0] STATE_FINISH = 4'd9;
  localparam logic [3:0] STATE_RESULT = 4'd10;
  localparam logic [3:0] STATE_RECORD = 4'd11;

  logic in_run;
  logic in_cover;
  logic in_result;
  logic in_record;

  assign in_run    = (u_job.state == STATE_RUN);
  assign in_cover  = (u_job.state == STATE_COVER);
  assign in_result = (u_job.state == STATE_RESULT);
  assign in_record = (u_job.state == STATE_RECORD);

  assign rec_status = status_e'(rec_data[0][7:0]);
  assign rec_seq    = rec_data[0][63:32];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      outstanding <= 1'b0;
      out_seq     <= '0;
      out_status  <= ST_OK;
      records_out <= '0;
      age         <= '0;
      aborted     <= 1'b0;
      releases    <= '0;
      abort_asked <= 1'b0;
      held        <= 1'b0;
    end else begin
      abort_asked <= abort_request;
      held        <= rec_valid && !rec_ready;
      held_data   <= rec_data;
      if (job_fire) begin
        outstanding <= 1'b1;
        out_seq     <= job_seq;
        out_status  <= job_status;
        age         <= '0;
        aborted     <= 1'b0;
        releases    <= '0;
      end else begin
        if (outstanding) age <= age + 1'b1;
        if (abort_taken) aborted <= 1'b1;
        if (job_chip_release) releases <= releases + 1'b1;
      end
      if (rec_fire) begin
        outstanding <= 1'b0;
        records_out <= records_out + 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  always_comb begin
    if (rst_n) begin
      // harness and design agree on the job held
      if (job_valid) begin
        assert (job_status == ST_OK || job_status == ST_DESC_ERROR ||
                job_status == ST_CODE_ERROR || job_status == ST_BAD_DESCRIPTOR);
        if (job_status == ST_OK) assert (job_blocks != '0 && job_blocks <= 7'd15);
      end
      assert (outstanding == busy);
      if (outstanding) begin
        assert (current_seq == out_seq && out_seq == records_out);
        assert (u_job.status == out_status);
        assert (u_job.aborted == (aborted || abort_taken));
        assert (u_job.chip_owned == (out_status == ST_OK));
        if (out_status != ST_OK) assert (in_record);
        if (in_record) begin
          assert (releases + 2'(job_chip_release) == 2'(u_job.chip_owned));
        end else begin
          assert (releases + 2'(job_chip_release) == 2'(u_job.chip_released));
        end
      end

      // abstract units follow the design's state
      if (loop_running) assert (in_run && !go && released == u_job.chip_released);
      if (in_run && !go) assert (loop_running);
      if (cover_pending) assert (in_cover);
      if (in_result) assert (finish_pending || detect_result_valid);
      if (finish_pending) assert (in_result);
      if (busy && u_job.state < STATE_RUN) begin
        assert (!u_job.chip_released && releases == '0 && !job_chip_release);
        assert (!loop_running && !final_started && !finish_pending);
      end
      if (in_record || u_job.state == STATE_FINISH) assert (!loop_running && !finish_pending);
      if (pin_valid) assert (u_job.state >= STATE_SETTLE && u_job.state <= STATE_FINISH);
      if (!loop_running) assert (!final_started);

      // one record per job, in submission order
      assert (records_out + SEQ_W'(outstanding) == jobs_taken);
      if (job_fire) assert (!outstanding);
      if (rec_valid) assert (outstanding);
      if (rec_valid) assert (rec_seq == out_seq && rec_seq == records_out);
      if (held) assert (rec_valid && rec_data == held_data);

      // completion within the bound
      if (CHECK_BOUND) assert (int'(age) <= BOUND);

      // outcome
      if (rec_valid && out_status != ST_OK) assert (rec_status == out_status);
      if (rec_valid && out_status == ST_OK) begin
        assert (rec_status == ST_OK || rec_status == ST_DATA_UNAVAILABLE ||
                rec_status == ST_ABORTED);
      end
      if (rec_valid) assert ((rec_status == ST_ABORTED) == (aborted || abort_taken));

      // abort answers
      assert ((abort_taken || abort_dropped) == abort_asked);
      assert (!(abort_taken && abort_dropped));
      if (abort_taken) assert (outstanding && out_status == ST_OK && abort_seq == out_seq);

      // chip buffer and pin
      if (job_chip_release) assert (outstanding && out_status == ST_OK && releases == '0);
      if (rec_fire) assert (releases + 2'(job_chip_release) == 2'(out_status == ST_OK));
      if (pin_valid) assert (outstanding);
    end
  end

  // ---------------------------------------------------------------------------
  // Reachability
  // ---------------------------------------------------------------------------
  always_comb begin
    if (rst_n) begin
      cover (rec_fire && rec_status == ST_OK && rec_data[0][8+FLAG_SATURATED]);
      cover (rec_fire && rec_status == ST_ABORTED && u_job.chip_released);
      cover (rec_fire && rec_status == ST_DATA_UNAVAILABLE && records_out == SEQ_W'(1));
      cover (rec_fire && rec_status == ST_CODE_ERROR);
      cover (abort_dropped && outstanding);
      cover (rec_fire && records_out == SEQ_W'(2));
    end
  end

endmodule
