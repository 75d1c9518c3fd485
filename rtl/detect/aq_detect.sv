// =============================================================================
// aq_detect.sv  Power accumulation, peak search and floor
// =============================================================================

module aq_detect
  import aq_pkg::*;
#(
    parameter bit WIDEBAND  = 1'b0,
    parameter int R5_DIGITS = R5_DIGITS_FULL
) (
    input logic                   clk,
    input logic                   rst_n,
          aq_detect_ctl_if.detect ctl,
          aq_xform_ctl_if.monitor xf,
          aq_lane_if.sink         lane
);

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------
  localparam int POINTS = points_of(n1_of(WIDEBAND), R5_DIGITS);
  localparam int BEATS = POINTS / LANES;
  localparam int INDEX_W = $clog2(BEATS);
  localparam int PLACE_W = $clog2(POINTS);
  localparam int ACC_CELLS = acc_cells_of(WIDEBAND);
  localparam int EXCLUSION = exclusion_of(WIDEBAND);
  localparam int LIST_DEPTH = 2 * EXCLUSION + 2;
  localparam int COUNT_W = $clog2(BEATS + 1);

  // Accumulator words hold power / 2^POWER_SHIFT, at most 2^24 per block,
  // with six guard bits for 64 blocks.
  localparam int ACC_W = 30;
  localparam int POWER_SHIFT = 15;
  localparam int XEXP_W = 12;
  localparam int AMOUNT_W = 6;
  localparam int CELL_SUM_W = ACC_W + $clog2(POINTS);
  localparam int FLOOR_W = CELL_SUM_W + $clog2(CELLS);

  // The lists settle LIST_DEPTH clocks and the cell sum SUM_LATENCY clocks
  // after the last final value. Both are handed over at the later of the two.
  localparam int SUM_LATENCY = 5;
  localparam int FLUSH = (LIST_DEPTH > SUM_LATENCY) ? LIST_DEPTH : SUM_LATENCY;
  localparam int FLUSH_W = $clog2(FLUSH + 1);

  localparam logic [AMOUNT_W-1:0] AMOUNT_MAX = '1;
  localparam logic signed [XEXP_W:0] GAP_MAX = (XEXP_W + 1)'(AMOUNT_MAX);

  // ---------------------------------------------------------------------------
  // Job state
  // ---------------------------------------------------------------------------
  typedef enum logic [1:0] {
    COLLECT,
    FINISH,
    FORMAT,
    HOLD
  } job_state_e;

  job_state_e               job_state;
  logic                     quiet;
  logic                     result_start;
  logic                     result_done;
  logic                     result_busy;
  logic                     merge_busy;
  logic                     lane_busy;
  logic                     param_busy;
  logic                     armed;
  logic       [FLUSH_W-1:0] flush_count;
  logic                     list_busy_any;

  // A context may come while the previous cell is still being merged
  assign quiet = !armed && !lane_busy && !param_busy && flush_count == '0 && !list_busy_any;
  assign result_start = job_state == FINISH && quiet && !merge_busy && !result_busy;

  always_ff @(posedge clk) begin
    if (!rst_n || ctl.job_start) begin
      job_state <= COLLECT;
    end else begin
      case (job_state)
        COLLECT: if (ctl.job_finish) job_state <= FINISH;
        FINISH:  if (result_start) job_state <= FORMAT;
        FORMAT:  if (result_done) job_state <= HOLD;
        default: job_state <= HOLD;
      endcase
    end
  end

  assign ctl.ready = job_state == COLLECT && quiet;
  assign ctl.result_valid = job_state == HOLD;

  // ---------------------------------------------------------------------------
  // Context of the running correlation transform
  // ---------------------------------------------------------------------------
  logic [    CELL_W-1:0] doppler_cell;
  logic [ACC_SLOT_W-1:0] acc_slot;
  logic [ ACC_CELLS-1:0] slot_select;
  logic                  first;
  logic                  last;
  logic [   COUNT_W-1:0] beat_count;
  logic                  beat;
  logic                  first_beat;
  logic                  sat_watch;

  assign beat       = armed && lane.valid;
  assign first_beat = beat && beat_count == '0;

  always_ff @(posedge clk) begin
    if (!rst_n || ctl.job_start) begin
      armed      <= 1'b0;
      beat_count <= '0;
    end else if (ctl.context_valid) begin
      armed      <= 1'b1;
      beat_count <= '0;
    end else if (beat) begin
      armed      <= beat_count != COUNT_W'(BEATS - 1);
      beat_count <= beat_count + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (ctl.context_valid) begin
      doppler_cell <= ctl.doppler_cell;
      acc_slot     <= ctl.acc_slot;
      first        <= ctl.first_block;
      last         <= ctl.last_block;
      for (int slot = 0; slot < ACC_CELLS; slot++) begin
        slot_select[slot] <= ctl.acc_slot == ACC_SLOT_W'(slot);
      end
    end
  end

  // done_sat of a transform belongs to the context given at its start
  always_ff @(posedge clk) begin
    if (!rst_n || ctl.job_start) begin
      sat_watch <= 1'b0;
    end else if (ctl.context_valid) begin
      sat_watch <= 1'b1;
    end else if (xf.done) begin
      sat_watch <= 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // Block exponent and alignment shifts
  // ---------------------------------------------------------------------------
  // The first beat's out_exp gives the block exponent 2 out_exp + POWER_SHIFT.
  // The shifts are ready two clocks later, and each lane registers its own
  // copy before that beat reaches its alignment stage. The gap is therefore
  // formed from xf.out_exp in the cycle of the first beat, against the slot
  // exponent taken with the context.
  logic                       param_step;
  logic signed [  XEXP_W-1:0] next_block_exp;
  logic signed [  XEXP_W-1:0] block_exp;
  logic signed [  XEXP_W-1:0] acc_exp;
  logic signed [    XEXP_W:0] exp_gap;
  logic        [AMOUNT_W-1:0] power_shift;
  logic        [AMOUNT_W-1:0] acc_shift;
  logic signed [  XEXP_W-1:0] stream_exp;
  logic signed [  XEXP_W-1:0] exp_table      [ACC_CELLS];
  logic        [    XEXP_W:0] power_gap;

  assign param_busy     = param_step;
  assign power_gap      = (XEXP_W + 1)'(POWER_SHIFT) - exp_gap;
  assign next_block_exp = 2 * XEXP_W'(xf.out_exp) + XEXP_W'(POWER_SHIFT);

  always_ff @(posedge clk) begin
    if (!rst_n || ctl.job_start) begin
      param_step <= 1'b0;
    end else begin
      param_step <= first_beat;
    end
  end

  always_ff @(posedge clk) begin
    if (ctl.context_valid) begin
      for (int slot = 0; slot < ACC_CELLS; slot++) begin
        if (ctl.acc_slot == ACC_SLOT_W'(slot)) acc_exp <= exp_table[slot];
      end
    end
    if (first_beat) begin
      block_exp <= next_block_exp;
      exp_gap   <= (XEXP_W + 1)'(next_block_exp) - (XEXP_W + 1)'(acc_exp);
    end
    if (param_step) begin
      if (first || exp_gap >= 0) begin
        power_shift <= AMOUNT_W'(POWER_SHIFT);
        acc_shift   <= (first || exp_gap > GAP_MAX) ? AMOUNT_MAX : AMOUNT_W'(exp_gap);
        stream_exp  <= block_exp;
      end else begin
        power_shift <= (power_gap > GAP_MAX) ? AMOUNT_MAX : AMOUNT_W'(power_gap);
        acc_shift   <= '0;
        stream_exp  <= acc_exp;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int slot = 0; slot < ACC_CELLS; slot++) exp_table[slot] <= '0;
    end else if (param_step && !last) begin
      for (int slot = 0; slot < ACC_CELLS; slot++) begin
        if (acc_slot == ACC_SLOT_W'(slot)) begin
          exp_table[slot] <= (first || exp_gap >= 0) ? block_exp : acc_exp;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Lanes
  // ---------------------------------------------------------------------------
  logic                            in_valid;
  logic [INDEX_W-1:0]              in_index;
  logic [  LANES-1:0][ DATA_W-1:0] in_re;
  logic [  LANES-1:0][ DATA_W-1:0] in_im;
  logic [  LANES-1:0]              final_valid;
  logic [  LANES-1:0][INDEX_W-1:0] final_index;
  logic [  LANES-1:0][  ACC_W-1:0] final_value;
  logic [  LANES-1:0]              lane_saturated;
  logic [  LANES-1:0]              lane_active;

  always_ff @(posedge clk) begin
    if (!rst_n || ctl.job_start) begin
      in_valid <= 1'b0;
    end else begin
      in_valid <= beat;
    end
  end

  always_ff @(posedge clk) begin
    in_index <= lane.index;
    in_re    <= lane.re;
    in_im    <= lane.im;
  end

  for (genvar lane_number = 0; lane_number < LANES; lane_number++) begin : gen_lane
    aq_detect_lane #(
        .BEATS   (BEATS),
        .SLOTS   (ACC_CELLS),
        .ACC_W   (ACC_W),
        .AMOUNT_W(AMOUNT_W)
    ) u_lane (
        .clk        (clk),
        .rst_n      (rst_n),
        .flush      (ctl.job_start),
        .slot_select(slot_select),
        .first      (first),
        .last       (last),
        .power_shift(power_shift),
        .acc_shift  (acc_shift),
        .read_valid (beat),
        .read_index (lane.index),
        .in_valid   (in_valid),
        .in_index   (in_index),
        .in_re      (in_re[lane_number]),
        .in_im      (in_im[lane_number]),
        .out_valid  (final_valid[lane_number]),
        .out_index  (final_index[lane_number]),
        .out_value  (final_value[lane_number]),
        .saturated  (lane_saturated[lane_number]),
        .busy       (lane_active[lane_number])
    );
  end

  assign lane_busy = in_valid || |lane_active;

  // ---------------------------------------------------------------------------
  // Lane lists and cell sum
  // ---------------------------------------------------------------------------
  logic                                               handover;
  logic [     LANES-1:0][LIST_DEPTH-1:0]              list_valid;
  logic [     LANES-1:0][LIST_DEPTH-1:0][  ACC_W-1:0] list_value;
  logic [     LANES-1:0][LIST_DEPTH-1:0][INDEX_W-1:0] list_index;
  logic [     LANES-1:0]                              list_busy;
  logic [CELL_SUM_W-1:0]                              cell_sum;
  logic                                               sum_busy;
  logic                                               list_clear;
  logic [   COUNT_W-1:0]                              final_count;

  assign list_clear    = ctl.job_start || handover;
  assign list_busy_any = |list_busy || sum_busy;

  for (genvar lane_number = 0; lane_number < LANES; lane_number++) begin : gen_list
    aq_detect_topk #(
        .DEPTH  (LIST_DEPTH),
        .VALUE_W(ACC_W),
        .INDEX_W(INDEX_W)
    ) u_list (
        .clk        (clk),
        .rst_n      (rst_n),
        .clear      (list_clear),
        .in_valid   (final_valid[lane_number]),
        .in_value   (final_value[lane_number]),
        .in_index   (final_index[lane_number]),
        .entry_valid(list_valid[lane_number]),
        .entry_value(list_value[lane_number]),
        .entry_index(list_index[lane_number]),
        .busy       (list_busy[lane_number])
    );
  end

  aq_detect_cell_sum #(
      .VALUE_W(ACC_W),
      .SUM_W  (CELL_SUM_W)
  ) u_cell_sum (
      .clk     (clk),
      .rst_n   (rst_n),
      .clear   (list_clear),
      .in_valid(final_valid[0]),
      .in_value(final_value),
      .sum     (cell_sum),
      .busy    (sum_busy)
  );

  // Hand the lists over FLUSH clocks after the last final value
  always_ff @(posedge clk) begin
    if (!rst_n || ctl.job_start) begin
      final_count <= '0;
      flush_count <= '0;
    end else begin
      if (final_valid[0]) begin
        final_count <= (final_count == COUNT_W'(BEATS - 1)) ? '0 : final_count + 1'b1;
      end
      if (final_valid[0] && final_count == COUNT_W'(BEATS - 1)) begin
        flush_count <= FLUSH_W'(FLUSH);
      end else if (flush_count != '0) begin
        flush_count <= flush_count - 1'b1;
      end
    end
  end

  assign handover = flush_count == FLUSH_W'(1);

  // ---------------------------------------------------------------------------
  // Merge and job best
  // ---------------------------------------------------------------------------
  logic                      best_valid;
  logic        [  ACC_W-1:0] best_value;
  logic signed [ XEXP_W-1:0] best_exp;
  logic        [PLACE_W-1:0] best_place;
  logic        [ CELL_W-1:0] best_cell;
  logic        [  ACC_W-1:0] second_value;
  logic        [PLACE_W-1:0] second_place;
  logic                      floor_valid;
  logic        [FLOOR_W-1:0] floor_sum;
  logic signed [ XEXP_W-1:0] floor_exp;

  aq_detect_merge #(
      .BEATS     (BEATS),
      .DEPTH     (LIST_DEPTH),
      .EXCLUSION (EXCLUSION),
      .VALUE_W   (ACC_W),
      .XEXP_W    (XEXP_W),
      .CELL_SUM_W(CELL_SUM_W),
      .FLOOR_W   (FLOOR_W)
  ) u_merge (
      .clk         (clk),
      .rst_n       (rst_n),
      .clear       (ctl.job_start),
      .start       (handover),
      .list_valid  (list_valid),
      .list_value  (list_value),
      .list_index  (list_index),
      .doppler_cell(doppler_cell),
      .cell_exp    (stream_exp),
      .cell_sum    (cell_sum),
      .busy        (merge_busy),
      .best_valid  (best_valid),
      .best_value  (best_value),
      .best_exp    (best_exp),
      .best_place  (best_place),
      .best_cell   (best_cell),
      .second_value(second_value),
      .second_place(second_place),
      .floor_valid (floor_valid),
      .floor_sum   (floor_sum),
      .floor_exp   (floor_exp)
  );

  // ---------------------------------------------------------------------------
  // Result
  // ---------------------------------------------------------------------------
  logic               result_clipped;
  logic [RATIO_W-1:0] ratio;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ratio <= '0;
    end else if (ctl.job_start) begin
      ratio <= ctl.ratio;
    end
  end

  aq_detect_result #(
      .POINTS (POINTS),
      .VALUE_W(ACC_W),
      .XEXP_W (XEXP_W),
      .FLOOR_W(FLOOR_W)
  ) u_result (
      .clk         (clk),
      .rst_n       (rst_n),
      .clear       (ctl.job_start),
      .start       (result_start),
      .best_valid  (best_valid),
      .best_value  (best_value),
      .best_exp    (best_exp),
      .second_value(second_value),
      .floor_sum   (floor_valid ? floor_sum : '0),
      .floor_exp   (floor_exp),
      .ratio       (ratio),
      .done        (result_done),
      .busy        (result_busy),
      .power_exp   (ctl.power_exp),
      .peak_mant   (ctl.peak_mant),
      .second_mant (ctl.second_mant),
      .floor_mant  (ctl.floor_mant),
      .detected    (ctl.detected),
      .zero_power  (ctl.zero_power),
      .clipped     (result_clipped)
  );

  assign ctl.peak_index   = best_valid ? POS_W'(best_place) : '0;
  assign ctl.peak_cell    = best_valid ? best_cell : '0;
  assign ctl.second_index = best_valid ? POS_W'(second_place) : '0;

  // ---------------------------------------------------------------------------
  // Saturation
  // ---------------------------------------------------------------------------
  // Live, so that a job cut short can still report what it has seen
  logic saturated;

  always_ff @(posedge clk) begin
    if (!rst_n || ctl.job_start) begin
      saturated <= 1'b0;
    end else if ((xf.done && sat_watch && xf.done_sat) || |lane_saturated || result_clipped) begin
      saturated <= 1'b1;
    end
  end

  assign ctl.saturated = saturated;

endmodule
