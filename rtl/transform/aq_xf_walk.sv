// =============================================================================
// aq_xf_walk.sv  Digit counters stepping through one pass
// =============================================================================

module aq_xf_walk
  import aq_xf_pass_pkg::*;
#(
    parameter  int N1        = 8,
    parameter  int R5_DIGITS = 4,
    localparam int N1_W      = $clog2(N1)
) (
    input  logic                                      clk,
    input  logic                                      rst_n,
    input  logic                                      load,
    input  pass_kind_e                                load_kind,
    input  logic       [DIGIT_SEL_W-1:0]              load_digit,
    input  logic                                      step,
    output logic                                      busy,
    output logic                                      final_step,
    output pass_kind_e                                kind,
    output logic       [DIGIT_SEL_W-1:0]              digit_sel,
    output logic       [       N1_W-1:0]              group,
    output logic       [  R5_DIGITS-1:0][DIGIT_W-1:0] digit
);

  // ---------------------------------------------------------------------------
  // Constants
  // ---------------------------------------------------------------------------
  localparam int FIRST_TOP_DIGIT = (N1 % 5) - 1;  // top digit of (N/5 - 1) mod N2

  localparam logic [DIGIT_W-1:0] DIGIT_LAST = DIGIT_W'(4);
  localparam logic [N1_W-1:0] GROUP_LAST_R5 = N1_W'(N1 - 1);
  localparam logic [N1_W-1:0] GROUP_LAST_P8 = N1_W'(1);
  localparam logic [N1_W-1:0] GROUP_LAST_P32 = N1_W'(7);

  // ---------------------------------------------------------------------------
  // Carry chains
  // ---------------------------------------------------------------------------
  logic [R5_DIGITS-1:0] digit_top;
  logic [R5_DIGITS-1:0] up_inc;
  logic                 up_all;
  logic [R5_DIGITS-1:0] down_inc;
  logic                 down_all;
  logic [     N1_W-1:0] group_last;
  logic                 group_wrap;
  logic                 nested;
  logic                 first;
  logic                 crt_final;
  logic                 last_state;

  assign first  = kind == PASS_R5_FIRST;
  assign nested = kind == PASS_R5_MID || kind == PASS_R5_LAST;

  always_comb begin
    case (kind)
      PASS_P8:           group_last = GROUP_LAST_P8;
      PASS_P16, PASS_P2: group_last = GROUP_LAST_P32;
      default:           group_last = GROUP_LAST_R5;
    endcase
  end

  assign group_wrap = group == group_last;

  always_comb begin
    for (int i = 0; i < R5_DIGITS; i++) digit_top[i] = digit[i] == DIGIT_LAST;
  end

  // Ascending chain: the first pass counts n mod N2, power-of-two passes count columns
  always_comb begin
    logic carry;
    carry = first ? 1'b1 : group_wrap;
    for (int i = 0; i < R5_DIGITS; i++) begin
      up_inc[i] = carry;
      carry     = carry & digit_top[i];
    end
    up_all = carry;
  end

  // Descending chain skipping the butterfly digit, so that the last pass walks k2 in order
  always_comb begin
    logic carry;
    carry = 1'b1;
    for (int i = R5_DIGITS - 1; i >= 0; i--) begin
      if (i == int'(digit_sel)) begin
        down_inc[i] = 1'b0;
      end else begin
        down_inc[i] = carry;
        carry       = carry & digit_top[i];
      end
    end
    down_all = carry;
  end

  // ---------------------------------------------------------------------------
  // Last step
  // ---------------------------------------------------------------------------
  always_comb begin
    crt_final = group == GROUP_LAST_R5;
    for (int i = 0; i < R5_DIGITS - 1; i++) crt_final = crt_final & digit_top[i];
    crt_final = crt_final & (digit[R5_DIGITS-1] == DIGIT_W'(FIRST_TOP_DIGIT));
  end

  always_comb begin
    if (first) last_state = crt_final;
    else if (nested) last_state = (group == GROUP_LAST_R5) && down_all;
    else last_state = up_all;
  end

  assign final_step = busy && last_state;

  // ---------------------------------------------------------------------------
  // Counters
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy      <= 1'b0;
      kind      <= PASS_R5_FIRST;
      digit_sel <= '0;
      group     <= '0;
      digit     <= '0;
    end else if (load) begin
      busy      <= 1'b1;
      kind      <= load_kind;
      digit_sel <= load_digit;
      group     <= '0;
      digit     <= '0;
    end else if (step && busy) begin
      if (final_step) busy <= 1'b0;

      if (nested) begin
        if (down_all) group <= group + 1'b1;
        for (int i = 0; i < R5_DIGITS; i++) begin
          if (down_inc[i]) digit[i] <= digit_top[i] ? '0 : digit[i] + 1'b1;
        end
      end else begin
        if (first) group <= group + 1'b1;
        else group <= group_wrap ? '0 : group + 1'b1;
        for (int i = 0; i < R5_DIGITS; i++) begin
          if (up_inc[i]) digit[i] <= digit_top[i] ? '0 : digit[i] + 1'b1;
        end
      end
    end
  end

endmodule
