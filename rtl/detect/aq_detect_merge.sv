// =============================================================================
// aq_detect_merge.sv  Cell peak, second peak, job best and floor sum
// =============================================================================

module aq_detect_merge
  import aq_pkg::*;
#(
    parameter  int BEATS      = 1000,
    parameter  int DEPTH      = 10,
    parameter  int EXCLUSION  = 4,
    parameter  int VALUE_W    = 30,
    parameter  int XEXP_W     = 12,
    parameter  int CELL_SUM_W = 43,
    parameter  int FLOOR_W    = 49,
    localparam int INDEX_W    = $clog2(BEATS),
    localparam int POINTS     = LANES * BEATS,
    localparam int PLACE_W    = $clog2(POINTS)
) (
    input logic clk,
    input logic rst_n,
    input logic clear,

    // lane lists and cell totals, taken at start
    input  logic                                                 start,
    input  logic        [     LANES-1:0][DEPTH-1:0]              list_valid,
    input  logic        [     LANES-1:0][DEPTH-1:0][VALUE_W-1:0] list_value,
    input  logic        [     LANES-1:0][DEPTH-1:0][INDEX_W-1:0] list_index,
    input  logic        [    CELL_W-1:0]                         doppler_cell,
    input  logic signed [    XEXP_W-1:0]                         cell_exp,
    input  logic        [CELL_SUM_W-1:0]                         cell_sum,
    output logic                                                 busy,

    // job best
    output logic                      best_valid,
    output logic        [VALUE_W-1:0] best_value,
    output logic signed [ XEXP_W-1:0] best_exp,
    output logic        [PLACE_W-1:0] best_place,
    output logic        [ CELL_W-1:0] best_cell,
    output logic        [VALUE_W-1:0] second_value,
    output logic        [PLACE_W-1:0] second_place,

    // job floor sum
    output logic                      floor_valid,
    output logic        [FLOOR_W-1:0] floor_sum,
    output logic signed [ XEXP_W-1:0] floor_exp
);

  localparam int AMOUNT_W = 6;
  localparam int LEAD_W = $clog2(VALUE_W + 1);
  localparam int STEP_W = $clog2(DEPTH + 3);
  localparam int DIFF_W = PLACE_W + 1;

  localparam logic signed [DIFF_W-1:0] NEAR = DIFF_W'(EXCLUSION);
  localparam logic signed [DIFF_W-1:0] WRAP = DIFF_W'(POINTS - EXCLUSION);
  localparam logic [AMOUNT_W-1:0] AMOUNT_MAX = '1;
  localparam logic signed [XEXP_W:0] GAP_MAX = (XEXP_W + 1)'(AMOUNT_MAX);
  localparam int LOW_W = 32;
  localparam int HIGH_W = FLOOR_W - LOW_W;

  typedef struct packed {
    logic               valid;
    logic [VALUE_W-1:0] value;
    logic [PLACE_W-1:0] place;
  } entry_t;

  // Larger value first, then lower place
  function automatic logic better(input entry_t a, input entry_t b);
    return a.valid && (!b.valid || a.value > b.value || (a.value == b.value && a.place < b.place));
  endfunction

  function automatic entry_t pick(input entry_t a, input entry_t b);
    return better(b, a) ? b : a;
  endfunction

  function automatic logic [LEAD_W-1:0] leading_zeros(input logic [VALUE_W-1:0] value);
    leading_zeros = LEAD_W'(VALUE_W);
    for (int bit_index = 0; bit_index < VALUE_W; bit_index++) begin
      if (value[bit_index]) leading_zeros = LEAD_W'(VALUE_W - 1 - bit_index);
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  typedef enum logic [2:0] {
    IDLE,
    PEAK,
    SCAN,
    SECOND,
    NORMALISE,
    COMPARE
  } state_e;

  state_e              state;
  logic   [STEP_W-1:0] step;
  logic                phase_end;

  always_comb begin
    case (state)
      PEAK, SECOND: phase_end = step == STEP_W'(2);
      SCAN:         phase_end = step == STEP_W'(DEPTH + 1);
      default:      phase_end = step == STEP_W'(1);
    endcase
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      state <= IDLE;
      step  <= '0;
    end else if (state == IDLE) begin
      step <= '0;
      if (start) state <= PEAK;
    end else if (phase_end) begin
      step <= '0;
      case (state)
        PEAK:      state <= SCAN;
        SCAN:      state <= SECOND;
        SECOND:    state <= NORMALISE;
        NORMALISE: state <= COMPARE;
        default:   state <= IDLE;
      endcase
    end else begin
      step <= step + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Snapshot of the lists
  // ---------------------------------------------------------------------------
  entry_t      [     LANES-1:0][DEPTH-1:0] snapshot;
  logic        [    CELL_W-1:0]            cell_held;
  logic signed [    XEXP_W-1:0]            exp_held;
  logic        [CELL_SUM_W-1:0]            sum_held;

  always_ff @(posedge clk) begin
    if (state == IDLE && start) begin
      for (int lane = 0; lane < LANES; lane++) begin
        for (int slot = 0; slot < DEPTH; slot++) begin
          snapshot[lane][slot].valid <= list_valid[lane][slot];
          snapshot[lane][slot].value <= list_value[lane][slot];
          snapshot[lane][slot].place <= PLACE_W'(list_index[lane][slot]) + PLACE_W'(lane * BEATS);
        end
      end
      cell_held <= doppler_cell;
      exp_held  <= cell_exp;
      sum_held  <= cell_sum;
    end else if (state == SCAN) begin
      for (int lane = 0; lane < LANES; lane++) begin
        for (int slot = 0; slot < DEPTH - 1; slot++) begin
          snapshot[lane][slot] <= snapshot[lane][slot+1];
        end
        snapshot[lane][DEPTH-1].valid <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Cell peak from the list heads
  // ---------------------------------------------------------------------------
  entry_t pair_low;
  entry_t pair_high;
  entry_t quad;
  entry_t peak;

  always_ff @(posedge clk) begin
    if (state == PEAK) begin
      pair_low  <= pick(snapshot[0][0], snapshot[1][0]);
      pair_high <= pick(snapshot[2][0], snapshot[3][0]);
      quad      <= pick(pair_low, pair_high);
      peak      <= pick(quad, snapshot[4][0]);
    end
  end

  // ---------------------------------------------------------------------------
  // Second peak scan
  // ---------------------------------------------------------------------------
  // Lists are sorted, so the first entry of a lane outside the exclusion
  // window is that lane's best candidate.
  entry_t      [ LANES-1:0] distance_entry;
  logic signed [DIFF_W-1:0] distance       [LANES];
  entry_t      [ LANES-1:0] outside_entry;
  entry_t      [ LANES-1:0] lane_second;
  logic                     distance_live;

  always_ff @(posedge clk) begin
    distance_live <= state == SCAN && step < STEP_W'(DEPTH);
    for (int lane = 0; lane < LANES; lane++) begin
      distance_entry[lane] <= snapshot[lane][0];
      distance[lane] <= DIFF_W'(snapshot[lane][0].place) - DIFF_W'(peak.place);
      outside_entry[lane] <= distance_entry[lane];
      outside_entry[lane].valid <= distance_live && distance_entry[lane].valid &&
          (distance[lane] > NEAR || distance[lane] < -NEAR) &&
          distance[lane] < WRAP && distance[lane] > -WRAP;
    end
  end

  always_ff @(posedge clk) begin
    if (state == PEAK) begin
      for (int lane = 0; lane < LANES; lane++) lane_second[lane].valid <= 1'b0;
    end else begin
      for (int lane = 0; lane < LANES; lane++) begin
        if (outside_entry[lane].valid && !lane_second[lane].valid) begin
          lane_second[lane] <= outside_entry[lane];
        end
      end
    end
  end

  entry_t second_low;
  entry_t second_high;
  entry_t second_quad;
  entry_t second;

  always_ff @(posedge clk) begin
    if (state == SECOND) begin
      second_low  <= pick(lane_second[0], lane_second[1]);
      second_high <= pick(lane_second[2], lane_second[3]);
      second_quad <= pick(second_low, second_high);
      second      <= pick(second_quad, lane_second[4]);
    end
  end

  // ---------------------------------------------------------------------------
  // Normalisation
  // ---------------------------------------------------------------------------
  logic        [ LEAD_W-1:0] lead;
  logic        [VALUE_W-1:0] norm_mant;
  logic signed [ XEXP_W-1:0] norm_exp;
  logic                      norm_nonzero;
  logic        [VALUE_W-1:0] best_mant;
  logic signed [ XEXP_W-1:0] best_norm_exp;
  logic                      best_nonzero;

  always_ff @(posedge clk) begin
    if (state == NORMALISE) begin
      lead         <= leading_zeros(peak.value);
      norm_mant    <= peak.value << lead;
      norm_exp     <= exp_held + XEXP_W'(VALUE_W - 1) - XEXP_W'(lead);
      norm_nonzero <= peak.valid && peak.value != '0;
    end
  end

  // ---------------------------------------------------------------------------
  // Comparison with the job best
  // ---------------------------------------------------------------------------
  logic exp_greater;
  logic exp_equal;
  logic mant_greater;
  logic mant_equal;
  logic cell_lower;
  logic cell_equal;
  logic place_lower;
  logic replace;

  always_ff @(posedge clk) begin
    exp_greater  <= norm_exp > best_norm_exp;
    exp_equal    <= norm_exp == best_norm_exp;
    mant_greater <= norm_mant > best_mant;
    mant_equal   <= norm_mant == best_mant;
    cell_lower   <= cell_held < best_cell;
    cell_equal   <= cell_held == best_cell;
    place_lower  <= peak.place < best_place;
  end

  // Zero values carry no exponent, so only the tie rule orders them
  always_comb begin
    logic tie_wins;
    tie_wins = cell_lower || (cell_equal && place_lower);
    if (!best_valid) replace = 1'b1;
    else if (norm_nonzero != best_nonzero) replace = norm_nonzero;
    else if (!norm_nonzero) replace = tie_wins;
    else replace = exp_greater || (exp_equal && (mant_greater || (mant_equal && tie_wins)));
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      best_valid <= 1'b0;
    end else if (state == COMPARE && step == STEP_W'(1) && replace) begin
      best_valid <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (state == COMPARE && step == STEP_W'(1) && replace) begin
      best_value    <= peak.value;
      best_exp      <= exp_held;
      best_place    <= peak.place;
      best_cell     <= cell_held;
      best_mant     <= norm_mant;
      best_norm_exp <= norm_exp;
      best_nonzero  <= norm_nonzero;
      second_value  <= second.valid ? second.value : '0;
      second_place  <= second.place;
    end
  end

  // ---------------------------------------------------------------------------
  // Floor sum
  // ---------------------------------------------------------------------------
  // The cell sum and the running job sum are aligned to the larger exponent.
  // A zero term keeps the other term's exponent, because the exponent of a
  // zero transform output means nothing.
  logic [6:1] floor_step;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      floor_step <= '0;
    end else begin
      floor_step <= {floor_step[5:1], state == IDLE && start};
    end
  end

  logic signed [    XEXP_W:0] exp_gap;
  logic                       cell_zero;
  logic                       job_zero;
  logic        [AMOUNT_W-1:0] job_amount;
  logic        [AMOUNT_W-1:0] cell_amount;
  logic signed [  XEXP_W-1:0] exp_next     [3:6];
  logic        [ FLOOR_W-1:0] job_aligned;
  logic        [ FLOOR_W-1:0] cell_aligned;
  logic        [     LOW_W:0] low_sum;
  logic        [  HIGH_W-1:0] job_high;
  logic        [  HIGH_W-1:0] cell_high;

  function automatic logic [AMOUNT_W-1:0] capped(input logic signed [XEXP_W:0] gap);
    return gap > GAP_MAX ? AMOUNT_MAX : AMOUNT_W'(gap);
  endfunction

  always_ff @(posedge clk) begin
    if (floor_step[1]) begin
      exp_gap   <= (XEXP_W + 1)'(exp_held) - (XEXP_W + 1)'(floor_exp);
      cell_zero <= sum_held == '0;
      job_zero  <= !floor_valid || floor_sum == '0;
    end
    if (floor_step[2]) begin
      job_amount  <= '0;
      cell_amount <= '0;
      exp_next[3] <= floor_exp;
      if (job_zero) begin
        job_amount  <= AMOUNT_MAX;
        exp_next[3] <= exp_held;
      end else if (cell_zero) begin
        cell_amount <= AMOUNT_MAX;
      end else if (exp_gap >= 0) begin
        job_amount  <= capped(exp_gap);
        exp_next[3] <= exp_held;
      end else begin
        cell_amount <= capped(-exp_gap);
      end
    end
    for (int stage = 4; stage <= 6; stage++) exp_next[stage] <= exp_next[stage-1];
  end

  aq_detect_rshift #(
      .IN_W    (FLOOR_W),
      .OUT_W   (FLOOR_W),
      .AMOUNT_W(AMOUNT_W)
  ) u_job_align (
      .clk    (clk),
      .value  (floor_sum),
      .amount (job_amount),
      .rounded(job_aligned)
  );

  aq_detect_rshift #(
      .IN_W    (FLOOR_W),
      .OUT_W   (FLOOR_W),
      .AMOUNT_W(AMOUNT_W)
  ) u_cell_align (
      .clk    (clk),
      .value  (FLOOR_W'(sum_held)),
      .amount (cell_amount),
      .rounded(cell_aligned)
  );

  // Low half first, high half with its carry a clock later
  always_ff @(posedge clk) begin
    low_sum   <= (LOW_W + 1)'(job_aligned[LOW_W-1:0]) + (LOW_W + 1)'(cell_aligned[LOW_W-1:0]);
    job_high  <= job_aligned[FLOOR_W-1:LOW_W];
    cell_high <= cell_aligned[FLOOR_W-1:LOW_W];
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      floor_valid <= 1'b0;
      floor_sum   <= '0;
      floor_exp   <= '0;
    end else if (floor_step[6]) begin
      floor_valid <= 1'b1;
      floor_sum   <= {job_high + cell_high + HIGH_W'(low_sum[LOW_W]), low_sum[LOW_W-1:0]};
      floor_exp   <= exp_next[6];
    end
  end

  assign busy = state != IDLE || |floor_step;

endmodule
