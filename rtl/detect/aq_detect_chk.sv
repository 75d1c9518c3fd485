// =============================================================================
// aq_detect_chk.sv  Assertions for aq_detect
// =============================================================================

module aq_detect_chk
  import aq_pkg::*;
#(
    parameter bit WIDEBAND  = 1'b0,
    parameter int R5_DIGITS = R5_DIGITS_FULL,
    localparam int POINTS   = points_of(n1_of(WIDEBAND), R5_DIGITS),
    localparam int BEATS    = POINTS / LANES,
    localparam int INDEX_W  = $clog2(BEATS)
) (
    input logic clk,
    input logic rst_n,

    // control port
    input logic                         job_start,
    input logic                         job_finish,
    input logic                         context_valid,
    input logic        [    CELL_W-1:0] doppler_cell,
    input logic        [ACC_SLOT_W-1:0] acc_slot,
    input logic                         first_block,
    input logic                         last_block,
    input logic                         ready,
    input logic                         result_valid,
    input logic        [   POWER_W-1:0] peak_mant,
    input logic        [     POS_W-1:0] peak_index,
    input logic        [    CELL_W-1:0] peak_cell,
    input logic        [   POWER_W-1:0] second_mant,
    input logic        [     POS_W-1:0] second_index,
    input logic        [   POWER_W-1:0] floor_mant,
    input logic signed [     EXP_W-1:0] power_exp,
    input logic                         detected,
    input logic                         zero_power,

    // transform and lane
    input logic               done,
    input logic               lane_valid,
    input logic [INDEX_W-1:0] lane_index,

    // internal
    input logic armed,
    input logic lane_busy,
    input logic handover,
    input logic merge_busy,
    input logic result_start
);

  localparam int ACC_CELLS = acc_cells_of(WIDEBAND);
  localparam int EXCLUSION = exclusion_of(WIDEBAND);
  localparam int COUNT_W = $clog2(BEATS + 1);
  localparam logic signed [EXP_W-1:0] EXP_LOW = -EXP_W'(1 << (EXP_W - 1));

  // ---------------------------------------------------------------------------
  // Job bookkeeping
  // ---------------------------------------------------------------------------
  logic                 job_open;
  logic                 finish_seen;
  logic [    CELLS-1:0] last_seen;
  logic [ACC_CELLS-1:0] slot_open;
  logic [   CELL_W-1:0] slot_cell     [ACC_CELLS];
  logic                 beats_open;
  logic [  COUNT_W-1:0] beat_total;
  logic [    BEATS-1:0] index_seen;
  logic                 done_open;
  logic [     CELL_W:0] last_contexts;
  logic [     CELL_W:0] handovers;
  logic                 slot_known;
  logic                 slot_matches;

  always_comb begin
    slot_known   = 1'b0;
    slot_matches = 1'b0;
    for (int slot = 0; slot < ACC_CELLS; slot++) begin
      if (acc_slot == ACC_SLOT_W'(slot)) begin
        slot_known   = slot_open[slot];
        slot_matches = slot_cell[slot] == doppler_cell;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      job_open      <= 1'b0;
      finish_seen   <= 1'b0;
      last_seen     <= '0;
      slot_open     <= '0;
      beats_open    <= 1'b0;
      beat_total    <= '0;
      index_seen    <= '0;
      done_open     <= 1'b0;
      last_contexts <= '0;
      handovers     <= '0;
    end else begin
      if (job_start) begin
        job_open      <= 1'b1;
        finish_seen   <= 1'b0;
        last_seen     <= '0;
        slot_open     <= '0;
        beats_open    <= 1'b0;
        done_open     <= 1'b0;
        last_contexts <= '0;
        handovers     <= '0;
      end
      if (job_finish) begin
        job_open    <= 1'b0;
        finish_seen <= 1'b1;
      end
      if (context_valid) begin
        beats_open <= 1'b1;
        beat_total <= '0;
        index_seen <= '0;
        done_open  <= 1'b1;
        if (last_block) begin
          last_seen[doppler_cell] <= 1'b1;
          last_contexts           <= last_contexts + 1'b1;
        end
        for (int slot = 0; slot < ACC_CELLS; slot++) begin
          if (acc_slot == ACC_SLOT_W'(slot)) begin
            slot_open[slot] <= !last_block;
            slot_cell[slot] <= doppler_cell;
          end
        end
      end else if (beats_open && lane_valid) begin
        beat_total <= beat_total + 1'b1;
        index_seen[lane_index] <= 1'b1;
        if (beat_total == COUNT_W'(BEATS - 1)) beats_open <= 1'b0;
      end
      if (done && !context_valid) done_open <= 1'b0;
      if (handover) handovers <= handovers + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Control port rules
  // ---------------------------------------------------------------------------
  context_when_ready :
  assert property (@(posedge clk) disable iff (!rst_n) context_valid |-> ready);

  context_inside_job :
  assert property (@(posedge clk) disable iff (!rst_n) context_valid |-> job_open && !job_start);

  context_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    context_valid |-> int'(doppler_cell) < CELLS && int'(acc_slot) < ACC_CELLS);

  // Every cell's last block comes once per job
  last_block_once :
  assert property (@(posedge clk) disable iff (!rst_n)
    context_valid && last_block |-> !last_seen[doppler_cell]);

  // A later block adds to an accumulator that a first block of the same cell opened
  block_after_first :
  assert property (@(posedge clk) disable iff (!rst_n)
    context_valid && !first_block |-> slot_known && slot_matches);

  finish_after_done :
  assert property (@(posedge clk) disable iff (!rst_n) job_finish |-> job_open && !beats_open);

  ready_not_armed :
  assert property (@(posedge clk) disable iff (!rst_n) ready |-> !armed);

  // The lanes read the accumulator seven clocks before they write it back, so
  // a block must not start while the block before still has writes in flight
  context_after_writes :
  assert property (@(posedge clk) disable iff (!rst_n) context_valid |-> !lane_busy);

  // ---------------------------------------------------------------------------
  // Lane beats
  // ---------------------------------------------------------------------------
  beat_index_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    beats_open && lane_valid |-> int'(lane_index) < BEATS);

  // The property reads one bit of the vector. The wire is kept public, so the
  // simulator samples that bit alone and not the whole vector in every time step.
  logic index_seen_at_lane  /* verilator public_flat_rd */;
  assign index_seen_at_lane = index_seen[lane_index];

  beat_index_once :
  assert property (@(posedge clk) disable iff (!rst_n)
    beats_open && lane_valid && !context_valid |-> !index_seen_at_lane);

  beats_before_next_context :
  assert property (@(posedge clk) disable iff (!rst_n) context_valid |-> !beats_open);

  done_after_beats :
  assert property (@(posedge clk) disable iff (!rst_n) done && done_open |-> !beats_open);

  // ---------------------------------------------------------------------------
  // Merge
  // ---------------------------------------------------------------------------
  // The merge of one cell ends before the next cell can hand its lists over
  handover_merge_idle :
  assert property (@(posedge clk) disable iff (!rst_n) handover |-> !merge_busy);

  handover_after_last_block :
  assert property (@(posedge clk) disable iff (!rst_n) handover |-> handovers < last_contexts);

  // Every last block is merged once before the result is formed
  all_cells_merged :
  assert property (@(posedge clk) disable iff (!rst_n) result_start |-> handovers == last_contexts);

  // ---------------------------------------------------------------------------
  // Result
  // ---------------------------------------------------------------------------
  result_after_finish :
  assert property (@(posedge clk) disable iff (!rst_n) result_valid |-> finish_seen);

  result_held :
  assert property (@(posedge clk) disable iff (!rst_n) result_valid && !job_start |=> result_valid);

  result_stable :
  assert property (@(posedge clk) disable iff (!rst_n) result_valid && !job_start |=> $stable(
      {
        peak_mant,
        peak_index,
        peak_cell,
        second_mant,
        second_index,
        floor_mant,
        power_exp,
        detected,
        zero_power
      }
  ));

  peak_not_below_second :
  assert property (@(posedge clk) disable iff (!rst_n) result_valid |-> peak_mant >= second_mant);

  peak_normalised :
  assert property (@(posedge clk) disable iff (!rst_n)
    result_valid && !zero_power && power_exp != EXP_LOW |-> peak_mant[POWER_W-1]);

  zero_record :
  assert property (@(posedge clk) disable iff (!rst_n)
    result_valid && zero_power |-> peak_mant == '0 && second_mant == '0 && floor_mant == '0 &&
        !detected && power_exp == '0);

  no_cell_result :
  assert property (@(posedge clk) disable iff (!rst_n) result_valid && last_contexts == '0 |->
    zero_power && peak_index == '0 && peak_cell == '0 && second_index == '0);

  detect_needs_floor :
  assert property (@(posedge clk) disable iff (!rst_n)
    result_valid && detected |-> floor_mant != '0);

  indexes_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    result_valid |-> int'(peak_index) < POINTS && int'(second_index) < POINTS &&
        int'(peak_cell) < CELLS);

  function automatic int circular_distance(input int a, input int b);
    int gap;
    gap = (a > b) ? a - b : b - a;
    return (gap < POINTS - gap) ? gap : POINTS - gap;
  endfunction

  second_outside_exclusion :
  assert property (@(posedge clk) disable iff (!rst_n)
    result_valid && last_contexts != '0 |-> circular_distance(
      int'(peak_index), int'(second_index)
  ) > EXCLUSION);

  // ---------------------------------------------------------------------------
  // Cover points
  // ---------------------------------------------------------------------------
  int   second_distance;
  logic result_before;
  logic result_new;

  // The result is held until the next job starts, so count it once
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      result_before <= 1'b0;
    end else begin
      result_before <= result_valid;
    end
  end

  assign result_new = result_valid && !result_before;

  // Circular distance of the second peak from the peak
  always_comb begin
    second_distance = int'(second_index) - int'(peak_index);
    if (second_distance < 0) second_distance = second_distance + POINTS;
    if (second_distance > POINTS / 2) second_distance = POINTS - second_distance;
  end

  cp_detect_peak_index_first :
  cover property (@(posedge clk) disable iff (!rst_n)
    result_new && !zero_power && peak_index == '0);

  cp_detect_peak_index_last :
  cover property (@(posedge clk) disable iff (!rst_n)
    result_new && !zero_power && int'(peak_index) == POINTS - 1);

  cp_detect_peak_cell_first :
  cover property (@(posedge clk) disable iff (!rst_n) result_new && !zero_power && peak_cell == '0);

  cp_detect_peak_cell_last :
  cover property (@(posedge clk) disable iff (!rst_n)
    result_new && !zero_power && int'(peak_cell) == CELLS - 1);

  cp_detect_second_peak_outside_exclusion :
  cover property (@(posedge clk) disable iff (!rst_n)
    result_new && second_mant != '0 && second_distance == EXCLUSION + 1);

  cp_detect_detection_set :
  cover property (@(posedge clk) disable iff (!rst_n) result_new && detected);

  cp_detect_detection_clear :
  cover property (@(posedge clk) disable iff (!rst_n) result_new && !detected);

  cp_detect_zero_floor :
  cover property (@(posedge clk) disable iff (!rst_n) result_new && floor_mant == '0);

endmodule

bind aq_detect aq_detect_chk #(
    .WIDEBAND (WIDEBAND),
    .R5_DIGITS(R5_DIGITS)
) u_aq_detect_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .job_start    (ctl.job_start),
    .job_finish   (ctl.job_finish),
    .context_valid(ctl.context_valid),
    .doppler_cell (ctl.doppler_cell),
    .acc_slot     (ctl.acc_slot),
    .first_block  (ctl.first_block),
    .last_block   (ctl.last_block),
    .ready        (ctl.ready),
    .result_valid (ctl.result_valid),
    .peak_mant    (ctl.peak_mant),
    .peak_index   (ctl.peak_index),
    .peak_cell    (ctl.peak_cell),
    .second_mant  (ctl.second_mant),
    .second_index (ctl.second_index),
    .floor_mant   (ctl.floor_mant),
    .power_exp    (ctl.power_exp),
    .detected     (ctl.detected),
    .zero_power   (ctl.zero_power),
    .done         (xf.done),
    .lane_valid   (lane.valid),
    .lane_index   (lane.index),
    .armed        (armed),
    .lane_busy    (lane_busy),
    .handover     (handover),
    .merge_busy   (merge_busy),
    .result_start (result_start)
);
