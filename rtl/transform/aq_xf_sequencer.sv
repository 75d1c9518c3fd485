// =============================================================================
// aq_xf_sequencer.sv  Pass schedule, shifts, exponent and completion
// =============================================================================

module aq_xf_sequencer
  import aq_pkg::DATA_W;
  import aq_pkg::SHIFT_W;
  import aq_pkg::EXP_W;
  import aq_xf_pass_pkg::*;
#(
    parameter int N1        = 8,
    parameter int R5_DIGITS = 4
) (
    input logic clk,
    input logic rst_n,

    // Transform control
    input  logic                      start,
    input  logic signed [SHIFT_W-1:0] in_shift,
    input  logic signed [  EXP_W-1:0] in_exp,
    output logic                      ready,
    output logic signed [  EXP_W-1:0] out_exp,
    output logic                      done,
    output logic                      done_sat,

    // Pass control
    output logic                          load,
    output pass_kind_e                    load_kind,
    output logic        [DIGIT_SEL_W-1:0] load_digit,
    output pass_kind_e                    pass_kind,
    output logic signed [    SHIFT_W-1:0] pass_shift,

    // Pass events
    input logic              bits_valid,
    input logic [BITS_W-1:0] bits,
    input logic              out_step,
    input logic              out_final,
    input logic              sat
);

  // ---------------------------------------------------------------------------
  // States
  // ---------------------------------------------------------------------------
  typedef enum logic [1:0] {
    ST_IDLE = 2'd0,
    ST_RUN  = 2'd1,
    ST_LOAD = 2'd2
  } state_e;

  state_e                        state;
  logic        [     PASS_W-1:0] pass_index;

  // ---------------------------------------------------------------------------
  // Next pass
  // ---------------------------------------------------------------------------
  logic                          accept;
  pass_kind_e                    next_kind;
  logic        [DIGIT_SEL_W-1:0] next_digit;
  logic signed [    SHIFT_W-1:0] next_shift;
  logic signed [    SHIFT_W-1:0] chosen_shift;

  assign accept = state == ST_IDLE && start;
  assign ready  = state == ST_IDLE;

  always_comb begin
    next_kind  = pass_kind_of(N1, R5_DIGITS, int'(pass_index) + 1);
    next_digit = DIGIT_SEL_W'(pass_digit_of(N1, R5_DIGITS, int'(pass_index) + 1));
  end

  // A largest component below 2^bits and growth below 2^g give g + bits - 19
  assign next_shift = SHIFT_W'(growth_of(next_kind)) + SHIFT_W'(bits) - SHIFT_W'(DATA_W - 1);

  assign load       = accept || state == ST_LOAD;
  assign load_kind  = accept ? PASS_R5_FIRST : next_kind;
  assign load_digit = accept ? DIGIT_SEL_W'(R5_DIGITS - 1) : next_digit;

  // ---------------------------------------------------------------------------
  // Exponent sums
  // ---------------------------------------------------------------------------
  // A sum one bit wider than the exponent is out of range when its top two
  // bits differ, and it is then held at the bound of its sign.
  localparam int SUM_W = EXP_W + 1;
  localparam logic signed [EXP_W-1:0] EXP_HIGH = EXP_W'((1 << (EXP_W - 1)) - 1);
  localparam logic signed [EXP_W-1:0] EXP_LOW = -EXP_W'(1 << (EXP_W - 1));

  function automatic logic out_of_range(input logic signed [SUM_W-1:0] sum);
    return sum[SUM_W-1] != sum[SUM_W-2];
  endfunction

  function automatic logic signed [EXP_W-1:0] held(input logic signed [SUM_W-1:0] sum);
    logic signed [EXP_W-1:0] value;
    value = EXP_W'(sum);
    if (out_of_range(sum)) value = sum[SUM_W-1] ? EXP_LOW : EXP_HIGH;
    return value;
  endfunction

  if (SHIFT_W > EXP_W) begin : gen_width_check
    $error("aq_xf_sequencer: a pass shift must not be wider than the exponent");
  end

  logic signed [EXP_W-1:0] exponent;
  logic signed [SUM_W-1:0] pass_sum;

  assign pass_sum = SUM_W'(exponent) + SUM_W'(chosen_shift);

  // ---------------------------------------------------------------------------
  // Pass state
  // ---------------------------------------------------------------------------
  // in_exp and in_shift are registered at the start and added in the next
  // clock, because in_exp comes through the store's settings table.
  // A held exponent is exact when the first pass wrote only zeros, because
  // every later pass then writes zeros too. Otherwise it saturates the result.
  logic sum_pending;
  logic sat_total;
  logic exp_held;
  logic data_nonzero;
  logic first_out;
  logic last_beat;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state        <= ST_IDLE;
      pass_kind    <= PASS_R5_FIRST;
      pass_index   <= '0;
      pass_shift   <= '0;
      chosen_shift <= '0;
      exponent     <= '0;
      sum_pending  <= 1'b0;
      sat_total    <= 1'b0;
      exp_held     <= 1'b0;
      data_nonzero <= 1'b0;
      first_out    <= 1'b0;
      last_beat    <= 1'b0;
    end else begin
      last_beat <= out_step && out_final;
      if (sat) sat_total <= 1'b1;

      case (state)
        ST_IDLE: begin
          if (start) begin
            state        <= ST_RUN;
            pass_kind    <= PASS_R5_FIRST;
            pass_index   <= '0;
            pass_shift   <= in_shift;
            chosen_shift <= in_shift;
            exponent     <= in_exp;
            sum_pending  <= 1'b1;
            sat_total    <= 1'b0;
            exp_held     <= 1'b0;
            data_nonzero <= 1'b0;
            first_out    <= 1'b1;
          end
        end

        ST_RUN: begin
          if (sum_pending) begin
            sum_pending <= 1'b0;
            exponent    <= held(pass_sum);
            if (out_of_range(pass_sum)) exp_held <= 1'b1;
          end
          if (bits_valid) begin
            state        <= ST_LOAD;
            chosen_shift <= next_shift;
            if (pass_index == '0) data_nonzero <= bits != '0;
          end
          if (out_step) first_out <= 1'b0;
          if (last_beat) state <= ST_IDLE;
        end

        ST_LOAD: begin
          state      <= ST_RUN;
          pass_kind  <= next_kind;
          pass_index <= pass_index + 1'b1;
          pass_shift <= chosen_shift;
          exponent   <= held(pass_sum);
          if (out_of_range(pass_sum)) exp_held <= 1'b1;
        end

        default: state <= ST_IDLE;
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // Completion
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_exp  <= '0;
      done     <= 1'b0;
      done_sat <= 1'b0;
    end else begin
      done <= last_beat;
      if (last_beat) done_sat <= sat_total || (exp_held && data_nonzero);
      if (state == ST_RUN && out_step && first_out) out_exp <= exponent;
    end
  end

endmodule
