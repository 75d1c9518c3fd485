// =============================================================================
// aq_seq_job.sv  Job intake, residency, pin, abort and records
// =============================================================================

module aq_seq_job
  import aq_pkg::*;
#(
    parameter  bit WIDEBAND = 1'b0,
    localparam int SLOTS    = slots_of(WIDEBAND),
    localparam int LENGTH_W = $clog2(SLOTS + 1)
) (
    input logic clk,
    input logic rst_n,

    // job intake
    input  logic                       job_valid,
    output logic                       job_ready,
    input  status_e                    job_status,
    input  logic    [       SEQ_W-1:0] job_seq,
    input  logic    [RING_INDEX_W-1:0] job_desc_index,
    input  logic    [   JOB_TAG_W-1:0] job_tag,
    input  logic    [     EPOCH_W-1:0] job_start_epoch,
    input  logic    [    BLOCKS_W-1:0] job_blocks,
    input  logic    [     PHASE_W-1:0] job_centre_freq,
    input  logic    [     RATIO_W-1:0] job_ratio,
    input  logic                       job_chip_buffer,
    output logic                       job_chip_release,

    // records, abort and status
    output logic                                    rec_valid,
    input  logic                                    rec_ready,
    output logic [RECORD_WORDS-1:0][AXI_DATA_W-1:0] rec_data,
    input  logic                                    abort_request,
    output logic                                    abort_dropped,
    output logic                                    abort_taken,
    output logic [       SEQ_W-1:0]                 abort_seq,
    output logic                                    busy,
    output logic [       SEQ_W-1:0]                 current_seq,

    // residency and pin
    input  logic               epoch_valid,
    input  logic [EPOCH_W-1:0] newest_epoch,
    input  logic [EPOCH_W-1:0] oldest_epoch,
    input  logic [EPOCH_W-1:0] current_epoch,
    input  logic               capture_running,
    input  logic               capture_gap,
    output logic               pin_valid,
    output logic [EPOCH_W-1:0] pin_epoch,

    // detect job control and results
    output logic                      detect_job_start,
    output logic        [RATIO_W-1:0] detect_ratio,
    output logic                      detect_job_finish,
    input  logic                      detect_result_valid,
    input  logic        [POWER_W-1:0] detect_peak_mant,
    input  logic        [  POS_W-1:0] detect_peak_index,
    input  logic        [ CELL_W-1:0] detect_peak_cell,
    input  logic        [POWER_W-1:0] detect_second_mant,
    input  logic        [  POS_W-1:0] detect_second_index,
    input  logic        [POWER_W-1:0] detect_floor_mant,
    input  logic signed [  EXP_W-1:0] detect_power_exp,
    input  logic                      detect_detected,
    input  logic                      detect_saturated,
    input  logic                      detect_zero_power,

    // slot tags
    output logic                tag_flush,
    output logic                cover_start,
    output logic [ EPOCH_W-1:0] cover_epoch,
    output logic [LENGTH_W-1:0] cover_length,
    input  logic                setup_busy,
    input  logic                setup_done,
    input  logic [   SLOTS-1:0] group_covered,

    // search loop
    output logic                go,
    output logic                halt,
    output logic [BLOCKS_W-1:0] blocks,
    output logic [ EPOCH_W-1:0] start_epoch,
    output logic [ PHASE_W-1:0] centre_freq,
    output logic                chip_buffer,
    input  logic                loop_finished,
    input  logic                loop_saturated,
    input  logic                loop_final_started,
    input  logic                loop_final_firing,
    input  logic                loop_chip_release
);

  localparam int INDEX_W = (SLOTS > 1) ? $clog2(SLOTS) : 1;

  // Cycles from raising the pin to the first window sample that is used.
  // Capture must honour the pin and update its window within this time.
  localparam int SETTLE_CYCLES = 8;
  localparam int SETTLE_W = $clog2(SETTLE_CYCLES + 1);

  // Latency of the window check pipeline
  localparam int CHECK_LATENCY = 2;

  typedef enum logic [3:0] {
    JOB_IDLE,
    JOB_FLUSH,
    JOB_COVER,
    JOB_RANGE,
    JOB_PRECHECK,
    JOB_SETTLE,
    JOB_WAIT,
    JOB_START,
    JOB_RUN,
    JOB_FINISH,
    JOB_RESULT,
    JOB_RECORD
  } job_state_e;

  function automatic logic [INDEX_W-1:0] lowest_set(input logic [SLOTS-1:0] mask);
    lowest_set = '0;
    for (int k = SLOTS - 1; k >= 0; k--) begin
      if (mask[k]) lowest_set = INDEX_W'(k);
    end
  endfunction

  function automatic logic [INDEX_W-1:0] highest_set(input logic [SLOTS-1:0] mask);
    highest_set = '0;
    for (int k = 0; k < SLOTS; k++) begin
      if (mask[k]) highest_set = INDEX_W'(k);
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Job registers
  // ---------------------------------------------------------------------------
  job_state_e                    state;
  status_e                       status;
  logic       [RING_INDEX_W-1:0] desc_index;
  logic       [   JOB_TAG_W-1:0] tag;
  logic       [     RATIO_W-1:0] ratio;
  logic                          chip_owned;
  logic                          chip_released;
  logic                          aborted;
  logic                          gap_seen;
  logic                          flush_pending;
  logic                          cover_requested;
  logic       [    SETTLE_W-1:0] step_count;
  logic       [    BLOCKS_W-1:0] first_needed;
  logic       [    BLOCKS_W-1:0] last_needed;
  logic       [     EPOCH_W-1:0] range_first;
  logic       [     EPOCH_W-1:0] range_last;

  logic                          accept;
  logic                          searching;
  logic                          abort_now;
  logic                          record_load;
  status_e                       record_status;
  logic                          record_saturated;
  logic                          record_results;
  logic                          record_fill;

  assign job_ready    = (state == JOB_IDLE);
  assign accept       = job_valid && job_ready;
  assign busy         = (state != JOB_IDLE);
  assign detect_ratio = ratio;

  // ---------------------------------------------------------------------------
  // Abort capture
  // ---------------------------------------------------------------------------
  // A job is searched from its intake until its last correlation transform
  // has started. An abort in the start cycle of that transform is dropped.
  always_comb begin
    case (state)
      JOB_FLUSH, JOB_COVER, JOB_RANGE, JOB_PRECHECK, JOB_SETTLE, JOB_WAIT, JOB_START:
      searching = 1'b1;
      JOB_RUN: searching = !loop_final_started && !loop_final_firing;
      default: searching = 1'b0;
    endcase
  end

  // The loop sees the abort from the next cycle on. A start in the cycle of
  // the request stands either way, and the loop stays off the request path.
  assign abort_now = abort_request && searching;
  assign halt      = aborted;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      abort_taken   <= 1'b0;
      abort_dropped <= 1'b0;
      abort_seq     <= '0;
    end else begin
      abort_taken   <= abort_now;
      abort_dropped <= abort_request && !searching;
      if (abort_now) abort_seq <= current_seq;
    end
  end

  // ---------------------------------------------------------------------------
  // Window check
  // ---------------------------------------------------------------------------
  // Epochs compare modulo 2^32 by the sign of their difference, and each
  // 32-bit subtraction has a stage of its own.
  logic [EPOCH_W-1:0] first_minus_oldest;
  logic [EPOCH_W-1:0] newest_minus_last;
  logic [EPOCH_W-1:0] first_minus_current;
  logic [EPOCH_W-1:0] carry_needed;
  logic               current_follows;
  logic               before_window;
  logic               after_window;
  logic               first_past;
  logic               skipped_after_newest;
  logic               window_valid;
  logic               window_running;
  logic               inside_window;
  logic               past_missing;
  logic               window_missing;
  logic               all_resident;
  logic               unavailable;
  logic               past_unavailable;

  assign first_minus_oldest = range_first - oldest_epoch;
  assign newest_minus_last = newest_epoch - range_last;
  assign first_minus_current = range_first - current_epoch;

  // Tests current == newest + 1 without a carry chain. Bit k of
  // newest ^ current is the carry that bit k would need, and each carry must
  // follow from the bit below.
  assign carry_needed = newest_epoch ^ current_epoch;
  assign current_follows = carry_needed[0] &&
      (carry_needed[EPOCH_W-1:1] == (newest_epoch[EPOCH_W-2:0] & carry_needed[EPOCH_W-2:0]));

  assign inside_window = window_valid && !before_window && !after_window;
  assign window_missing = (window_valid && before_window) || (!window_running && !inside_window);

  // A block older than the one counting never arrives. With P in the past,
  // the range fails when the window is empty, or when it runs past NEWEST and
  // the block after NEWEST was counted without being completed. Only the
  // first check uses this. A waiting job ends at the restart after an overrun
  // pause and not before, so the next job is taken after that restart and
  // can wait for its blocks.
  assign past_missing = first_past && (!window_valid || (after_window && skipped_after_newest));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      before_window        <= 1'b0;
      after_window         <= 1'b0;
      first_past           <= 1'b0;
      skipped_after_newest <= 1'b0;
      window_valid         <= 1'b0;
      window_running       <= 1'b0;
      all_resident         <= 1'b0;
      unavailable          <= 1'b0;
      past_unavailable     <= 1'b0;
    end else begin
      before_window        <= first_minus_oldest[EPOCH_W-1];
      after_window         <= newest_minus_last[EPOCH_W-1];
      first_past           <= first_minus_current[EPOCH_W-1];
      skipped_after_newest <= !current_follows;
      window_valid         <= epoch_valid;
      window_running       <= capture_running;
      all_resident         <= inside_window;
      unavailable          <= window_missing;
      past_unavailable     <= past_missing;
    end
  end

  // ---------------------------------------------------------------------------
  // Coverage by stored spectra
  // ---------------------------------------------------------------------------
  logic             keep_both;
  logic [SLOTS-1:0] block_mask;
  logic [SLOTS-1:0] uncovered;

  assign keep_both = (blocks <= BLOCKS_W'(SLOTS / 2));

  always_comb begin
    for (int k = 0; k < SLOTS; k++) block_mask[k] = (BLOCKS_W'(k) < blocks);
  end

  assign uncovered    = ~group_covered & block_mask;
  assign tag_flush    = (state == JOB_FLUSH) && !setup_busy && flush_pending;
  assign cover_start  = (state == JOB_COVER) && !cover_requested && !setup_busy;
  assign cover_epoch  = start_epoch;
  assign cover_length = LENGTH_W'(blocks);

  // ---------------------------------------------------------------------------
  // Record contents
  // ---------------------------------------------------------------------------
  always_comb begin
    record_load      = 1'b0;
    record_status    = status;
    record_saturated = 1'b0;
    record_results   = 1'b0;
    case (state)
      JOB_IDLE: begin
        record_load   = accept && (job_status != ST_OK);
        record_status = job_status;
      end
      JOB_PRECHECK, JOB_SETTLE, JOB_WAIT: begin
        record_status = (aborted || abort_now) ? ST_ABORTED : ST_DATA_UNAVAILABLE;
        if (aborted) begin
          record_load = 1'b1;
        end else if (state == JOB_PRECHECK) begin
          record_load = (step_count == SETTLE_W'(CHECK_LATENCY)) && (unavailable || past_unavailable);
        end else if (state == JOB_WAIT) begin
          record_load = gap_seen || unavailable;
        end
      end
      JOB_RESULT: begin
        record_load      = detect_result_valid;
        record_status    = aborted ? ST_ABORTED : ST_OK;
        record_saturated = loop_saturated || detect_saturated;
        record_results   = !aborted;
      end
      default: ;
    endcase
  end

  // ---------------------------------------------------------------------------
  // Job state machine
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state           <= JOB_IDLE;
      status          <= ST_OK;
      current_seq     <= '0;
      desc_index      <= '0;
      tag             <= '0;
      ratio           <= '0;
      blocks          <= '0;
      start_epoch     <= '0;
      centre_freq     <= '0;
      chip_buffer     <= 1'b0;
      chip_owned      <= 1'b0;
      chip_released   <= 1'b0;
      aborted         <= 1'b0;
      gap_seen        <= 1'b0;
      flush_pending   <= 1'b0;
      cover_requested <= 1'b0;
      step_count      <= '0;
      first_needed    <= '0;
      last_needed     <= '0;
      range_first     <= '0;
      range_last      <= '0;
      pin_valid       <= 1'b0;
      pin_epoch       <= '0;
      go              <= 1'b0;
    end else begin
      go <= 1'b0;

      // restarts
      if (tag_flush) flush_pending <= capture_gap;
      else if (capture_gap) flush_pending <= 1'b1;
      gap_seen <= accept ? capture_gap : (gap_seen || capture_gap);

      if (abort_now) aborted <= 1'b1;
      if (loop_chip_release) chip_released <= 1'b1;

      case (state)
        JOB_IDLE: begin
          if (accept) begin
            status          <= job_status;
            current_seq     <= job_seq;
            desc_index      <= job_desc_index;
            tag             <= job_tag;
            ratio           <= job_ratio;
            blocks          <= job_blocks;
            start_epoch     <= job_start_epoch;
            centre_freq     <= job_centre_freq;
            chip_buffer     <= job_chip_buffer;
            chip_owned      <= (job_status == ST_OK);
            chip_released   <= 1'b0;
            aborted         <= 1'b0;
            cover_requested <= 1'b0;
            state           <= (job_status == ST_OK) ? JOB_FLUSH : JOB_RECORD;
          end
        end

        JOB_FLUSH: begin
          if (!setup_busy) begin
            first_needed <= '0;
            last_needed  <= blocks - BLOCKS_W'(1);
            state        <= keep_both ? JOB_COVER : JOB_RANGE;
          end
        end

        JOB_COVER: begin
          if (cover_start) cover_requested <= 1'b1;
          if (setup_done && cover_requested) begin
            first_needed <= BLOCKS_W'(lowest_set(uncovered));
            last_needed  <= BLOCKS_W'(highest_set(uncovered));
            state        <= (uncovered == '0) ? JOB_START : JOB_RANGE;
          end
        end

        JOB_RANGE: begin
          range_first <= start_epoch + EPOCH_W'(first_needed);
          range_last  <= start_epoch + EPOCH_W'(last_needed);
          step_count  <= '0;
          state       <= JOB_PRECHECK;
        end

        JOB_PRECHECK: begin
          step_count <= step_count + SETTLE_W'(1);
          if (step_count == SETTLE_W'(CHECK_LATENCY) && !record_load) begin
            pin_valid  <= 1'b1;
            pin_epoch  <= range_first;
            step_count <= '0;
            state      <= JOB_SETTLE;
          end
        end

        JOB_SETTLE: begin
          step_count <= step_count + SETTLE_W'(1);
          if (step_count == SETTLE_W'(SETTLE_CYCLES - 1)) state <= JOB_WAIT;
        end

        JOB_WAIT: begin
          if (!record_load && all_resident) state <= JOB_START;
        end

        JOB_START: begin
          go    <= 1'b1;
          state <= JOB_RUN;
        end

        JOB_RUN: begin
          if (loop_finished) state <= JOB_FINISH;
        end

        JOB_FINISH: begin
          pin_valid <= 1'b0;
          state     <= JOB_RESULT;
        end

        JOB_RESULT: ;

        JOB_RECORD: begin
          if (rec_valid && rec_ready) state <= JOB_IDLE;
        end

        default: state <= JOB_IDLE;
      endcase

      if (record_load) begin
        state     <= JOB_RECORD;
        pin_valid <= 1'b0;
      end
    end
  end

  assign detect_job_start  = (state == JOB_START);
  assign detect_job_finish = (state == JOB_FINISH);
  assign rec_valid         = (state == JOB_RECORD) && !record_fill;

  // ---------------------------------------------------------------------------
  // Chip buffer release
  // ---------------------------------------------------------------------------
  // Only OK jobs hold a buffer. One that ends before its code transform has
  // read the chips frees the buffer with its record.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      job_chip_release <= 1'b0;
    end else begin
      job_chip_release <= loop_chip_release ||
          (record_load && state != JOB_IDLE && chip_owned && !chip_released);
    end
  end

  // ---------------------------------------------------------------------------
  // Record assembly
  // ---------------------------------------------------------------------------
  // The outcome is registered with the decision and the record words are
  // filled in the cycle after, from the registered job fields, to keep the
  // state decode off the wide load.
  status_e fill_status;
  logic    fill_saturated;
  logic    fill_results;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      record_fill    <= 1'b0;
      fill_status    <= ST_OK;
      fill_saturated <= 1'b0;
      fill_results   <= 1'b0;
    end else begin
      record_fill <= record_load;
      if (record_load) begin
        fill_status    <= record_status;
        fill_saturated <= record_saturated;
        fill_results   <= record_results;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rec_data <= '0;
    end else if (record_fill) begin
      rec_data                      <= '0;
      rec_data[0][7:0]              <= fill_status;
      rec_data[0][8+FLAG_SATURATED] <= fill_saturated;
      rec_data[0][31:16]            <= tag;
      rec_data[0][63:32]            <= current_seq;
      rec_data[2][63:48]            <= desc_index;
      rec_data[3][63:32]            <= start_epoch;
      if (fill_results) begin
        rec_data[0][8+FLAG_DETECT] <= detect_detected;
        rec_data[0][8+FLAG_ZERO_POWER] <= detect_zero_power;
        rec_data[1] <= {
          detect_power_exp, 2'b00, detect_peak_cell, detect_peak_index, detect_peak_mant
        };
        rec_data[2][47:0] <= {detect_second_index, detect_second_mant};
        rec_data[3][31:0] <= detect_floor_mant;
      end
    end
  end

endmodule
