// =============================================================================
// aq_xf_pass_pkg.sv  Transform pass kinds, schedule and small helpers
// =============================================================================

package aq_xf_pass_pkg;

  // ---------------------------------------------------------------------------
  // Pass kinds
  // ---------------------------------------------------------------------------
  typedef enum logic [2:0] {
    PASS_R5_FIRST = 3'd0,
    PASS_R5_MID   = 3'd1,
    PASS_R5_LAST  = 3'd2,
    PASS_P8       = 3'd3,
    PASS_P16      = 3'd4,
    PASS_P2       = 3'd5
  } pass_kind_e;

  // ---------------------------------------------------------------------------
  // Widths
  // ---------------------------------------------------------------------------
  localparam int DIGIT_W = 3;  // one base-5 digit
  localparam int DIGIT_SEL_W = 2;  // digit position, R5_DIGITS <= 4
  localparam int SLOTS = 5;  // points per memory step
  localparam int BANK_W = 3;  // slot, bank or lane number
  localparam int PASS_W = 3;  // pass index
  localparam int BITS_W = 5;  // bit length of a 20-bit magnitude
  localparam int P2_TW_W = 5;  // W32 exponent

  // ---------------------------------------------------------------------------
  // Slot masks
  // ---------------------------------------------------------------------------
  localparam logic [SLOTS-1:0] SLOTS_ALL = 5'b11111;  // radix-5 step
  localparam logic [SLOTS-1:0] SLOTS_QUAD = 5'b01111;  // power-of-two step
  localparam logic [SLOTS-1:0] SLOTS_NONE = 5'b00000;

  // ---------------------------------------------------------------------------
  // Elaboration helpers
  // ---------------------------------------------------------------------------
  // Multiplicative inverse of the lane digit step (N1 mod 5)
  function automatic int lane_step_inverse(input int n1);
    for (int candidate = 1; candidate < 5; candidate++) begin
      if ((candidate * (n1 % 5)) % 5 == 1) return candidate;
    end
    return 0;
  endfunction

  // Radix-5 passes ahead of the power-of-two passes
  function automatic int pre_passes(input int r5_digits);
    return (r5_digits >= 3) ? 2 : 1;
  endfunction

  function automatic int pow2_passes(input int n1);
    return (n1 == 8) ? 1 : 2;
  endfunction

  function automatic int pass_count(input int n1, input int r5_digits);
    return r5_digits + pow2_passes(n1);
  endfunction

  // ---------------------------------------------------------------------------
  // Pass schedule
  // ---------------------------------------------------------------------------
  function automatic pass_kind_e pass_kind_of(input int n1, input int r5_digits, input int index);
    int pre;
    int pow2;
    pre  = pre_passes(r5_digits);
    pow2 = pow2_passes(n1);
    if (index == 0) return PASS_R5_FIRST;
    if (index < pre) return PASS_R5_MID;
    if (index == pre) return (n1 == 8) ? PASS_P8 : PASS_P16;
    if (index < pre + pow2) return PASS_P2;
    if (index == r5_digits + pow2 - 1) return PASS_R5_LAST;
    return PASS_R5_MID;
  endfunction

  // Base-5 digit of n2 worked on by a radix-5 pass
  function automatic int pass_digit_of(input int n1, input int r5_digits, input int index);
    int pre;
    int pow2;
    pre  = pre_passes(r5_digits);
    pow2 = pow2_passes(n1);
    if (index < pre) return r5_digits - 1 - index;
    if (index < pre + pow2) return 0;
    return r5_digits - 1 - (index - pow2);
  endfunction

  // log2 of the growth bound of a pass
  function automatic int growth_of(input pass_kind_e kind);
    case (kind)
      PASS_P8:  return 4;
      PASS_P16: return 5;
      PASS_P2:  return 2;
      default:  return 3;
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // Signal helpers
  // ---------------------------------------------------------------------------

  // Residue mod 5 of a value below 64, by conditional subtraction
  function automatic logic [BANK_W-1:0] fold5(input logic [5:0] value);
    logic [5:0] rest;
    rest = value;
    if (rest >= 6'd40) rest = rest - 6'd40;
    if (rest >= 6'd20) rest = rest - 6'd20;
    if (rest >= 6'd10) rest = rest - 6'd10;
    if (rest >= 6'd5) rest = rest - 6'd5;
    return rest[BANK_W-1:0];
  endfunction

endpackage
