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
  // Pass state
  // ---------------------------------------------------------------------------
  logic signed [EXP_W-1:0] exponent;
  logic                    sat_total;
  logic                    first_out;
  logic                    last_beat;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state        <= ST_IDLE;
      pass_kind    <= PASS_R5_FIRST;
      pass_index   <= '0;
      pass_shift   <= '0;
      chosen_shift <= '0;
      exponent     <= '0;
      sat_total    <= 1'b0;
      first_out    <= 1'b0;
      last_beat    <= 1'b0;
    end else begin
      last_beat <= out_step && out_final;
      if (sat) sat_total <= 1'b1;

      case (state)
        ST_IDLE: begin
          if (start) begin
            state      <= ST_RUN;
            pass_kind  <= PASS_R5_FIRST;
            pass_index <= '0;
            pass_shift <= in_shift;
            exponent   <= in_exp + EXP_W'(in_shift);
            sat_total  <= 1'b0;
            first_out  <= 1'b1;
          end
        end

        ST_RUN: begin
          if (bits_valid) begin
            state        <= ST_LOAD;
            chosen_shift <= next_shift;
          end
          if (out_step) first_out <= 1'b0;
          if (last_beat) state <= ST_IDLE;
        end

        ST_LOAD: begin
          state      <= ST_RUN;
          pass_kind  <= next_kind;
          pass_index <= pass_index + 1'b1;
          pass_shift <= chosen_shift;
          exponent   <= exponent + EXP_W'(chosen_shift);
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
      if (last_beat) done_sat <= sat_total;
      if (state == ST_RUN && out_step && first_out) out_exp <= exponent;
    end
  end

endmodule
