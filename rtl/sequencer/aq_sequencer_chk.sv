// =============================================================================
// aq_sequencer_chk.sv  Job order, cell visit and issue assertions
// =============================================================================

module aq_sequencer_chk
  import aq_pkg::*;
#(
    parameter  bit WIDEBAND = 1'b0,
    localparam int LENGTH_W = $clog2(slots_of(WIDEBAND) + 1)
) (
    input logic clk,
    input logic rst_n,

    // job intake
    input logic                       job_valid,
    input logic                       job_ready,
    input status_e                    job_status,
    input logic    [       SEQ_W-1:0] job_seq,
    input logic    [RING_INDEX_W-1:0] job_desc_index,
    input logic    [   JOB_TAG_W-1:0] job_tag,
    input logic    [     EPOCH_W-1:0] job_start_epoch,
    input logic    [    BLOCKS_W-1:0] job_blocks,
    input logic    [     PHASE_W-1:0] job_centre_freq,
    input logic                       job_chip_release,

    // records and abort
    input logic                                    rec_valid,
    input logic                                    rec_ready,
    input logic [RECORD_WORDS-1:0][AXI_DATA_W-1:0] rec_data,
    input logic                                    abort_request,
    input logic                                    abort_dropped,
    input logic                                    abort_taken,
    input logic [       SEQ_W-1:0]                 abort_seq,
    input logic                                    busy,

    // residency
    input logic               epoch_valid,
    input logic [EPOCH_W-1:0] newest_epoch,
    input logic [EPOCH_W-1:0] current_epoch,
    input logic               epoch_gap,
    input logic               pin_valid,
    input logic [EPOCH_W-1:0] pin_epoch,

    // transform
    input logic                      xf_ready,
    input logic                      xf_start,
    input logic signed [SHIFT_W-1:0] xf_in_shift,
    input logic signed [  EXP_W-1:0] xf_in_exp,
    input logic                      xf_done,

    // replica
    input logic                      replica_start,
    input xform_kind_e               replica_kind,
    input logic        [EPOCH_W-1:0] replica_epoch,
    input logic                      replica_offset,
    input logic        [PHASE_W-1:0] replica_centre,
    input logic                      replica_ready,
    input logic signed [SHIFT_W-1:0] replica_src_shift,
    input logic signed [  EXP_W-1:0] replica_src_exp,

    // spectrum store
    input logic                          store_arm,
    input logic                          store_arm_code,
    input logic        [     SLOT_W-1:0] store_arm_slot,
    input logic                          store_read_start,
    input logic        [     SLOT_W-1:0] store_read_slot,
    input logic signed [BIN_SHIFT_W-1:0] store_read_shift,
    input logic                          store_ready,
    input logic signed [    SHIFT_W-1:0] store_src_shift,
    input logic signed [      EXP_W-1:0] store_src_exp,

    // detect
    input logic                  detect_job_start,
    input logic                  detect_job_finish,
    input logic                  context_valid,
    input logic [    CELL_W-1:0] doppler_cell,
    input logic [ACC_SLOT_W-1:0] acc_slot,
    input logic                  first_block,
    input logic                  last_block,
    input logic                  detect_ready,

    input xform_kind_e source_kind,

    // slot tags and assignment
    input logic [slots_of(WIDEBAND)-1:0]              tag_valid,
    input logic [slots_of(WIDEBAND)-1:0][EPOCH_W-1:0] tag_epoch,
    input logic [slots_of(WIDEBAND)-1:0]              tag_offset,
    input logic [slots_of(WIDEBAND)-1:0][PHASE_W-1:0] tag_centre,
    input logic                                       assign_starved,

    // cover point sources
    input logic [ EPOCH_W-1:0] oldest_epoch,
    input logic                tag_flush,
    input logic                group_setup_start,
    input logic [LENGTH_W-1:0] group_setup_length,
    input logic                group_keep_both,
    input logic                tag_compare_valid,
    input logic                tag_compare_hit
);

  localparam int SLOTS = slots_of(WIDEBAND);
  localparam int CELLS_PER_SET = acc_cells_of(WIDEBAND);
  localparam int MAX_BLOCKS = max_blocks_of(WIDEBAND);
  localparam int COUNT_W = 16;
  localparam int INDEX_W = (SLOTS > 1) ? $clog2(SLOTS) : 1;
  localparam logic [EPOCH_W-1:0] BLOCK_LIMIT = MAX_BLOCKS;

  // ---------------------------------------------------------------------------
  // Job model
  // ---------------------------------------------------------------------------
  logic                           job_fire;
  logic                           rec_fire;
  logic                           outstanding;
  logic        [       SEQ_W-1:0] out_seq;
  status_e                        out_status;
  logic        [RING_INDEX_W-1:0] out_desc_index;
  logic        [   JOB_TAG_W-1:0] out_tag;
  logic        [     EPOCH_W-1:0] out_start_epoch;
  logic        [    BLOCKS_W-1:0] out_blocks;
  logic        [     PHASE_W-1:0] out_centre;
  logic        [       SEQ_W-1:0] job_count;
  logic                           record_seen;
  logic        [       SEQ_W-1:0] last_record_seq;
  logic        [     COUNT_W-1:0] code_count;
  logic        [     COUNT_W-1:0] data_count;
  logic        [     COUNT_W-1:0] corr_count;
  logic        [     COUNT_W-1:0] corr_total;
  logic        [             1:0] release_count;
  logic                           aborted_job;
  logic                           run_active;
  logic                           pin_at_run;
  logic                           in_flight;
  xform_kind_e                    flight_kind;
  logic        [            31:0] gap_count;
  logic        [            31:0] job_gap_count;

  assign job_fire   = job_valid && job_ready;
  assign rec_fire   = rec_valid && rec_ready;
  assign corr_total = COUNT_W'(CELLS) * COUNT_W'(out_blocks);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      outstanding     <= 1'b0;
      out_seq         <= '0;
      out_status      <= ST_OK;
      out_desc_index  <= '0;
      out_tag         <= '0;
      out_start_epoch <= '0;
      out_blocks      <= '0;
      out_centre      <= '0;
      job_count       <= '0;
      record_seen     <= 1'b0;
      last_record_seq <= '0;
      code_count      <= '0;
      data_count      <= '0;
      corr_count      <= '0;
      release_count   <= '0;
      aborted_job     <= 1'b0;
      run_active      <= 1'b0;
      pin_at_run      <= 1'b0;
      in_flight       <= 1'b0;
      flight_kind     <= XF_CODE;
      gap_count       <= '0;
      job_gap_count   <= '0;
    end else begin
      if (epoch_gap) gap_count <= gap_count + 32'd1;

      if (job_fire) begin
        outstanding     <= 1'b1;
        out_seq         <= job_seq;
        out_status      <= job_status;
        out_desc_index  <= job_desc_index;
        out_tag         <= job_tag;
        out_start_epoch <= job_start_epoch;
        out_blocks      <= job_blocks;
        out_centre      <= job_centre_freq;
        job_count       <= job_count + 1'b1;
        code_count      <= '0;
        data_count      <= '0;
        corr_count      <= '0;
        release_count   <= '0;
        aborted_job     <= 1'b0;
        job_gap_count   <= gap_count + 32'(epoch_gap);
      end else begin
        if (xf_start && source_kind == XF_CODE) code_count <= code_count + 1'b1;
        if (xf_start && source_kind == XF_DATA) data_count <= data_count + 1'b1;
        if (xf_start && source_kind == XF_CORR) corr_count <= corr_count + 1'b1;
        if (job_chip_release) release_count <= release_count + 2'd1;
        if (abort_taken) aborted_job <= 1'b1;
      end

      if (rec_fire) begin
        outstanding     <= 1'b0;
        record_seen     <= 1'b1;
        last_record_seq <= rec_data[0][63:32];
      end

      if (detect_job_start) begin
        run_active <= 1'b1;
        pin_at_run <= pin_valid;
      end else if (detect_job_finish) begin
        run_active <= 1'b0;
      end

      if (xf_start) begin
        in_flight   <= 1'b1;
        flight_kind <= source_kind;
      end else if (xf_done) begin
        in_flight <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Records in order, one per job
  // ---------------------------------------------------------------------------
  status_e             rec_status;
  logic    [SEQ_W-1:0] rec_seq;

  assign rec_status = status_e'(rec_data[0][7:0]);
  assign rec_seq    = rec_data[0][63:32];

  ok_job_length :
  assert property (@(posedge clk) disable iff (!rst_n)
    job_fire && job_status == ST_OK |-> job_blocks != '0 && job_blocks <= BLOCKS_W'(MAX_BLOCKS));

  one_job_at_a_time :
  assert property (@(posedge clk) disable iff (!rst_n) job_fire |-> !outstanding);

  record_has_job :
  assert property (@(posedge clk) disable iff (!rst_n) rec_valid |-> outstanding);

  record_matches_job :
  assert property (@(posedge clk) disable iff (!rst_n)
    rec_valid |-> rec_seq == out_seq && rec_data[0][31:16] == out_tag &&
        rec_data[2][63:48] == out_desc_index && rec_data[3][63:32] == out_start_epoch);

  first_record_seq_zero :
  assert property (@(posedge clk) disable iff (!rst_n) rec_fire && !record_seen |-> rec_seq == '0);

  record_seq_increments :
  assert property (@(posedge clk) disable iff (!rst_n)
    rec_fire && record_seen |-> rec_seq == last_record_seq + 1'b1);

  record_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    rec_valid && !rec_ready |=> rec_valid && $stable(
      rec_data
  ));

  busy_while_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n) outstanding |-> busy);

  error_status_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
    rec_valid && out_status != ST_OK |-> rec_status == out_status);

  ok_job_outcome :
  assert property (@(posedge clk) disable iff (!rst_n)
    rec_valid && out_status == ST_OK |->
        rec_status == ST_OK || rec_status == ST_DATA_UNAVAILABLE || rec_status == ST_ABORTED);

  error_record_empty :
  assert property (@(posedge clk) disable iff (!rst_n)
    rec_valid && rec_status != ST_OK |-> rec_data[1] == '0 && rec_data[2][47:0] == '0 &&
        rec_data[3][31:0] == '0 && rec_data[0][15:8] == ((rec_status == ST_ABORTED) ?
        (rec_data[0][15:8] & (8'd1 << FLAG_SATURATED)) : 8'd0));

  no_search_for_error_job :
  assert property (@(posedge clk) disable iff (!rst_n)
    xf_start |-> outstanding && out_status == ST_OK);

  // ---------------------------------------------------------------------------
  // Transform issue
  // ---------------------------------------------------------------------------
  start_when_ready :
  assert property (@(posedge clk) disable iff (!rst_n) xf_start |-> xf_ready);

  one_transform_at_a_time :
  assert property (@(posedge clk) disable iff (!rst_n) xf_start |-> !in_flight);

  start_inside_run :
  assert property (@(posedge clk) disable iff (!rst_n) xf_start |-> run_active);

  replica_with_start :
  assert property (@(posedge clk) disable iff (!rst_n)
    replica_start == (xf_start && source_kind != XF_CORR));

  store_arm_with_replica :
  assert property (@(posedge clk) disable iff (!rst_n) store_arm == replica_start);

  read_with_start :
  assert property (@(posedge clk) disable iff (!rst_n)
    store_read_start == (xf_start && source_kind == XF_CORR));

  context_with_read :
  assert property (@(posedge clk) disable iff (!rst_n) context_valid == store_read_start);

  replica_kind_matches :
  assert property (@(posedge clk) disable iff (!rst_n)
    replica_start |-> replica_kind == source_kind && store_arm_code == (source_kind == XF_CODE));

  sources_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
    xf_start |-> store_ready && (replica_start ? replica_ready : detect_ready));

  input_scaling_from_source :
  assert property (@(posedge clk) disable iff (!rst_n)
    xf_start |-> (source_kind == XF_CORR) ?
        (xf_in_shift == store_src_shift && xf_in_exp == store_src_exp) :
        (xf_in_shift == replica_src_shift && xf_in_exp == replica_src_exp));

  code_first :
  assert property (@(posedge clk) disable iff (!rst_n)
    xf_start |-> (source_kind == XF_CODE) ? (code_count == '0) : (code_count == 16'd1));

  finish_after_last_done :
  assert property (@(posedge clk) disable iff (!rst_n) detect_job_finish |-> !in_flight);

  // ---------------------------------------------------------------------------
  // Stored spectra
  // ---------------------------------------------------------------------------
  // Shadow of the slot contents, written when a data transform completes.
  logic [  SLOTS-1:0]              shadow_valid;
  logic [  SLOTS-1:0][EPOCH_W-1:0] shadow_epoch;
  logic [  SLOTS-1:0]              shadow_offset;
  logic [  SLOTS-1:0][PHASE_W-1:0] shadow_centre;
  logic [  SLOTS-1:0][       31:0] shadow_gap_count;
  logic [  SLOTS-1:0][  SEQ_W-1:0] shadow_writer;
  logic [INDEX_W-1:0]              write_slot;
  logic [INDEX_W-1:0]              arm_index;
  logic [INDEX_W-1:0]              read_index;

  assign arm_index  = store_arm_slot[INDEX_W-1:0];
  assign read_index = store_read_slot[INDEX_W-1:0];

  slot_numbers_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    xf_start |-> int'(store_arm_slot) < SLOTS && int'(store_read_slot) < SLOTS);

  logic [EPOCH_W-1:0] write_epoch;
  logic               write_offset;
  logic [PHASE_W-1:0] write_centre;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      shadow_valid <= '0;
    end else begin
      if (xf_start && source_kind == XF_DATA) begin
        shadow_valid[arm_index] <= 1'b0;
        write_slot              <= arm_index;
        write_epoch             <= replica_epoch;
        write_offset            <= replica_offset;
        write_centre            <= replica_centre;
      end
      if (xf_done && in_flight && flight_kind == XF_DATA) begin
        shadow_valid[write_slot]     <= 1'b1;
        shadow_epoch[write_slot]     <= write_epoch;
        shadow_offset[write_slot]    <= write_offset;
        shadow_centre[write_slot]    <= write_centre;
        shadow_gap_count[write_slot] <= job_gap_count;
        shadow_writer[write_slot]    <= out_seq;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Every cell and block exactly once
  // ---------------------------------------------------------------------------
  logic [  CELLS-1:0][MAX_BLOCKS-1:0] visited;
  logic [EPOCH_W-1:0]                 read_block;
  logic [ CELL_W-1:0]                 read_bin;

  logic                               read_in_range;

  assign read_block    = shadow_epoch[read_index] - out_start_epoch;
  assign read_in_range = (read_block < BLOCK_LIMIT) && (doppler_cell < CELL_W'(CELLS));
  assign read_bin   = doppler_cell >> 1;

  // The property reads one bit of the array. The wire is kept public, so the
  // simulator samples that bit alone and not the whole array in every time step.
  logic visited_at_read  /* verilator public_flat_rd */;
  assign visited_at_read = visited[doppler_cell][read_block[$clog2(MAX_BLOCKS)-1:0]];

  always_ff @(posedge clk) begin
    if (!rst_n || job_fire) begin
      visited <= '0;
    end else if (store_read_start && read_in_range) begin
      visited[doppler_cell][read_block[$clog2(MAX_BLOCKS)-1:0]] <= 1'b1;
    end
  end

  read_slot_filled :
  assert property (@(posedge clk) disable iff (!rst_n)
    store_read_start |-> shadow_valid[read_index]);

  read_slot_of_this_search :
  assert property (@(posedge clk) disable iff (!rst_n)
    store_read_start |-> shadow_centre[read_index] == out_centre &&
        shadow_offset[read_index] == doppler_cell[0] &&
        read_block < EPOCH_W'(out_blocks));

  read_slot_not_stale :
  assert property (@(posedge clk) disable iff (!rst_n)
    store_read_start |-> shadow_writer[read_index] == out_seq ||
        shadow_gap_count[read_index] == job_gap_count);

  cell_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    store_read_start |-> doppler_cell < CELL_W'(CELLS));

  cell_block_once :
  assert property (@(posedge clk) disable iff (!rst_n) store_read_start |-> !visited_at_read);

  bin_shift_of_cell :
  assert property (@(posedge clk) disable iff (!rst_n)
    store_read_start |-> store_read_shift == BIN_SHIFT_W'(read_bin) - BIN_SHIFT_W'(CELLS / 4));

  acc_slot_of_cell :
  assert property (@(posedge clk) disable iff (!rst_n)
    store_read_start |-> 32'(acc_slot) == 32'(read_bin) % CELLS_PER_SET);

  block_flags :
  assert property (@(posedge clk) disable iff (!rst_n)
    store_read_start |-> first_block == (read_block == '0) &&
        last_block == (read_block == EPOCH_W'(out_blocks) - 1'b1));

  ok_record_searched_all :
  assert property (@(posedge clk) disable iff (!rst_n)
    rec_valid && rec_status == ST_OK |-> corr_count == corr_total && code_count == 16'd1);

  no_search_without_run :
  assert property (@(posedge clk) disable iff (!rst_n)
    rec_valid && rec_status != ST_OK && rec_status != ST_ABORTED |->
        code_count == '0 && data_count == '0 && corr_count == '0);

  // No two valid tags name the same spectrum.
  logic tag_duplicate;

  always_comb begin
    tag_duplicate = 1'b0;
    for (int i = 0; i < SLOTS; i++) begin
      for (int k = i + 1; k < SLOTS; k++) begin
        if (tag_valid[i] && tag_valid[k] && tag_epoch[i] == tag_epoch[k] &&
            tag_offset[i] == tag_offset[k] && tag_centre[i] == tag_centre[k]) begin
          tag_duplicate = 1'b1;
        end
      end
    end
  end

  tags_unique :
  assert property (@(posedge clk) disable iff (!rst_n) !tag_duplicate);

  slot_assignment_fits :
  assert property (@(posedge clk) disable iff (!rst_n) !assign_starved);

  // ---------------------------------------------------------------------------
  // Pin and residency
  // ---------------------------------------------------------------------------
  logic [EPOCH_W-1:0] data_after_pin;
  logic               complete_seen;
  logic [EPOCH_W-1:0] newest_seen;
  logic [EPOCH_W-1:0] data_after_newest;
  logic [EPOCH_W-1:0] newest_minus_current;
  logic [EPOCH_W-1:0] current_seen;
  logic [EPOCH_W-1:0] current_step;

  assign data_after_pin       = replica_epoch - pin_epoch;
  assign data_after_newest    = newest_seen - replica_epoch;
  assign newest_minus_current = newest_epoch - current_epoch;
  assign current_step         = current_epoch - current_seen;

  // Newest complete block so far. A restart moves the window forward and
  // never back, so a block once complete stays complete.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      complete_seen <= 1'b0;
      newest_seen   <= '0;
    end else if (epoch_valid) begin
      complete_seen <= 1'b1;
      newest_seen   <= newest_epoch;
    end
  end

  // The counter and this copy both clear in reset
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      current_seen <= '0;
    end else begin
      current_seen <= current_epoch;
    end
  end

  data_block_complete :
  assert property (@(posedge clk) disable iff (!rst_n)
    xf_start && source_kind == XF_DATA |-> complete_seen && !data_after_newest[EPOCH_W-1]);

  data_read_pinned :
  assert property (@(posedge clk) disable iff (!rst_n)
    xf_start && source_kind == XF_DATA |-> pin_valid && !data_after_pin[EPOCH_W-1]);

  pin_held_while_running :
  assert property (@(posedge clk) disable iff (!rst_n) run_active && pin_at_run |-> pin_valid);

  pin_epoch_steady :
  assert property (@(posedge clk) disable iff (!rst_n) pin_valid |=> !pin_valid || $stable(
      pin_epoch
  ));

  // Epoch counter
  newest_before_current :
  assert property (@(posedge clk) disable iff (!rst_n)
    epoch_valid |-> newest_minus_current[EPOCH_W-1]);

  current_steps_by_one :
  assert property (@(posedge clk) disable iff (!rst_n) current_step <= EPOCH_W'(1));

  pin_only_for_job :
  assert property (@(posedge clk) disable iff (!rst_n) pin_valid |-> outstanding);

  // ---------------------------------------------------------------------------
  // Abort
  // ---------------------------------------------------------------------------
  logic final_started;

  assign final_started = outstanding && out_status == ST_OK && corr_total != '0 &&
      corr_count == corr_total;

  abort_answered :
  assert property (@(posedge clk) disable iff (!rst_n)
    abort_request |=> abort_taken != abort_dropped);

  abort_only_answered :
  assert property (@(posedge clk) disable iff (!rst_n)
    !abort_request |=> !abort_taken && !abort_dropped);

  abort_takes_current_job :
  assert property (@(posedge clk) disable iff (!rst_n)
    abort_taken |-> outstanding && out_status == ST_OK && abort_seq == out_seq);

  abort_after_final_dropped :
  assert property (@(posedge clk) disable iff (!rst_n)
    abort_request && (final_started || (store_read_start && corr_count + 1'b1 == corr_total))
        |=> abort_dropped);

  abort_while_idle_dropped :
  assert property (@(posedge clk) disable iff (!rst_n)
    abort_request && !outstanding |=> abort_dropped);

  no_start_after_abort :
  assert property (@(posedge clk) disable iff (!rst_n) abort_taken || aborted_job |-> !xf_start);

  aborted_record :
  assert property (@(posedge clk) disable iff (!rst_n)
    rec_valid |-> (rec_status == ST_ABORTED) == (aborted_job || abort_taken));

  // ---------------------------------------------------------------------------
  // Chip buffer release
  // ---------------------------------------------------------------------------
  release_for_ok_job :
  assert property (@(posedge clk) disable iff (!rst_n)
    job_chip_release |-> outstanding && out_status == ST_OK && release_count == '0);

  release_after_code_read :
  assert property (@(posedge clk) disable iff (!rst_n)
    job_chip_release |-> !(in_flight && flight_kind == XF_CODE));

  release_before_record :
  assert property (@(posedge clk) disable iff (!rst_n)
    rec_fire |-> release_count + 2'(job_chip_release) == 2'(out_status == ST_OK));

  // ---------------------------------------------------------------------------
  // Cover points
  // ---------------------------------------------------------------------------
  logic [FLAGS_W-1:0] rec_flags;
  logic [EPOCH_W-1:0] start_after_oldest;

  assign rec_flags          = rec_data[0][15:8];
  assign start_after_oldest = out_start_epoch - oldest_epoch;

  // Record status and flags
  cp_record_status_ok :
  cover property (@(posedge clk) disable iff (!rst_n) rec_fire && rec_status == ST_OK);

  cp_record_status_desc_error :
  cover property (@(posedge clk) disable iff (!rst_n) rec_fire && rec_status == ST_DESC_ERROR);

  cp_record_status_code_error :
  cover property (@(posedge clk) disable iff (!rst_n) rec_fire && rec_status == ST_CODE_ERROR);

  cp_record_status_bad_descriptor :
  cover property (@(posedge clk) disable iff (!rst_n)
    rec_fire && rec_status == ST_BAD_DESCRIPTOR);

  cp_record_status_data_unavailable :
  cover property (@(posedge clk) disable iff (!rst_n)
    rec_fire && rec_status == ST_DATA_UNAVAILABLE);

  cp_record_status_aborted :
  cover property (@(posedge clk) disable iff (!rst_n) rec_fire && rec_status == ST_ABORTED);

  cp_record_flag_detect :
  cover property (@(posedge clk) disable iff (!rst_n) rec_fire && rec_flags[FLAG_DETECT]);

  cp_record_flag_saturated :
  cover property (@(posedge clk) disable iff (!rst_n) rec_fire && rec_flags[FLAG_SATURATED]);

  cp_record_flag_zero_power :
  cover property (@(posedge clk) disable iff (!rst_n) rec_fire && rec_flags[FLAG_ZERO_POWER]);

  // Refill groups and slot tags
  cp_seq_refill_group_of_slots :
  cover property (@(posedge clk) disable iff (!rst_n)
    group_setup_start && !group_keep_both && 32'(group_setup_length) == SLOTS);

  cp_seq_refill_group_of_half_slots :
  cover property (@(posedge clk) disable iff (!rst_n)
    group_setup_start && group_keep_both && 32'(group_setup_length) == SLOTS / 2);

  cp_seq_tag_hit :
  cover property (@(posedge clk) disable iff (!rst_n) tag_compare_valid && tag_compare_hit);

  cp_seq_tag_miss :
  cover property (@(posedge clk) disable iff (!rst_n) tag_compare_valid && !tag_compare_hit);

  cp_seq_gap_then_tag_invalidation :
  cover property (@(posedge clk) disable iff (!rst_n) tag_flush && tag_valid != '0);

  // A job that starts on a block older than the window runs only on stored
  // spectra, because a missing block that is not stored ends the job first.
  cp_seq_spectrum_reused_after_block_left_ring :
  cover property (@(posedge clk) disable iff (!rst_n)
    detect_job_start && epoch_valid && start_after_oldest[EPOCH_W-1]);

  cp_seq_job_on_oldest_epoch :
  cover property (@(posedge clk) disable iff (!rst_n)
    detect_job_start && epoch_valid && out_start_epoch == oldest_epoch);

endmodule

bind aq_sequencer aq_sequencer_chk #(
    .WIDEBAND(WIDEBAND)
) u_sequencer_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .job_valid        (job.valid),
    .job_ready        (job.ready),
    .job_status       (job.status),
    .job_seq          (job.seq),
    .job_desc_index   (job.desc_index),
    .job_tag          (job.tag),
    .job_start_epoch  (job.start_epoch),
    .job_blocks       (job.blocks),
    .job_centre_freq  (job.centre_freq),
    .job_chip_release (job.chip_release),
    .rec_valid        (rec.valid),
    .rec_ready        (rec.ready),
    .rec_data         (rec.data),
    .abort_request    (rec.abort_request),
    .abort_dropped    (rec.abort_dropped),
    .abort_taken      (rec.abort_taken),
    .abort_seq        (rec.abort_seq),
    .busy             (rec.busy),
    .epoch_valid      (epoch.epoch_valid),
    .newest_epoch     (epoch.newest_epoch),
    .current_epoch    (epoch.current_epoch),
    .epoch_gap        (epoch.gap),
    .pin_valid        (epoch.pin_valid),
    .pin_epoch        (epoch.pin_epoch),
    .xf_ready         (xf.ready),
    .xf_start         (xf.start),
    .xf_in_shift      (xf.in_shift),
    .xf_in_exp        (xf.in_exp),
    .xf_done          (xf.done),
    .replica_start    (replica.start),
    .replica_kind     (replica.kind),
    .replica_epoch    (replica.epoch),
    .replica_offset   (replica.offset),
    .replica_centre   (replica.centre_freq),
    .replica_ready    (replica.ready),
    .replica_src_shift(replica.src_shift),
    .replica_src_exp  (replica.src_exp),
    .store_arm        (store.arm),
    .store_arm_code   (store.arm_code),
    .store_arm_slot   (store.arm_slot),
    .store_read_start (store.read_start),
    .store_read_slot  (store.read_slot),
    .store_read_shift (store.read_shift),
    .store_ready      (store.ready),
    .store_src_shift  (store.src_shift),
    .store_src_exp    (store.src_exp),
    .detect_job_start (detect.job_start),
    .detect_job_finish(detect.job_finish),
    .context_valid    (detect.context_valid),
    .doppler_cell     (detect.doppler_cell),
    .acc_slot         (detect.acc_slot),
    .first_block      (detect.first_block),
    .last_block       (detect.last_block),
    .detect_ready     (detect.ready),
    .source_kind      (source_kind),
    .tag_valid        (u_slots.tag_valid),
    .tag_epoch        (u_slots.tag_epoch),
    .tag_offset       (u_slots.tag_offset),
    .tag_centre       (u_slots.tag_centre),
    .assign_starved   (u_slots.setup_busy && (u_slots.assign_pending != '0) && (u_slots.free == '0)),
    .oldest_epoch      (epoch.oldest_epoch),
    .tag_flush         (tag_flush),
    .group_setup_start (u_loop.setup_start),
    .group_setup_length(u_loop.setup_length),
    .group_keep_both   (u_loop.setup_keep_both),
    .tag_compare_valid (u_slots.compare_valid),
    .tag_compare_hit   (|u_slots.match_this)
);
