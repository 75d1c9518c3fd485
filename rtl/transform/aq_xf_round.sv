// =============================================================================
// aq_xf_round.sv  Kernel output shift, convergent rounding and clip
// =============================================================================

module aq_xf_round #(
    parameter int IN_W   = 32,
    parameter int FRAC_W = 7
) (
    input  logic                              clk,
    input  logic signed [           IN_W-1:0] in_value,
    input  logic signed [aq_pkg::SHIFT_W-1:0] in_shift,
    output logic        [ aq_pkg::DATA_W-1:0] out_value,
    output logic                              out_clip
);

  import aq_pkg::DATA_W;
  import aq_pkg::SHIFT_W;

  // A left shift of DATA_W or more clips every nonzero value, and a right shift
  // of IN_W or more rounds every value to zero, so the amount is clamped to
  // that range before the barrel shifter.
  localparam int LEFT_MAX = DATA_W;
  localparam int EXTEND_W = IN_W + LEFT_MAX + 1;
  localparam int QUOTIENT_W = EXTEND_W - 1;
  localparam int INDEX_W = $clog2(EXTEND_W);
  localparam int AMOUNT_W = 8;
  localparam int ROUNDED_W = DATA_W + 2;

  localparam logic signed [AMOUNT_W-1:0] AMOUNT_MIN = AMOUNT_W'(-LEFT_MAX);
  localparam logic signed [AMOUNT_W-1:0] AMOUNT_MAX = AMOUNT_W'(IN_W);
  localparam logic signed [ROUNDED_W-1:0] VALUE_MAX = ROUNDED_W'((1 << (DATA_W - 1)) - 1);
  localparam logic signed [ROUNDED_W-1:0] VALUE_MIN = ROUNDED_W'(-(1 << (DATA_W - 1)));

  if (FRAC_W + (1 << (SHIFT_W - 1)) >= (1 << (AMOUNT_W - 1))) begin : g_bad_frac
    $error("aq_xf_round: FRAC_W too large for the shift amount");
  end

  logic signed [AMOUNT_W-1:0] amount;
  logic signed [AMOUNT_W-1:0] amount_clamped;
  logic [INDEX_W-1:0] index;
  logic signed [EXTEND_W-1:0] extended;
  logic signed [EXTEND_W-1:0] shifted;
  logic [EXTEND_W-1:0] below_mask;
  logic signed [QUOTIENT_W-1:0] quotient;
  logic quotient_fits;

  logic signed [DATA_W:0] low_q;
  logic half_q;
  logic sticky_q;
  logic fits_q;
  logic negative_q;

  logic increment;
  logic signed [ROUNDED_W-1:0] rounded;

  // ---------------------------------------------------------------------------
  // Shift
  // ---------------------------------------------------------------------------
  // extended = in_value * 2^(LEFT_MAX+1), so bit 0 of the shifted value is the
  // half bit and the bits shifted out below it form the sticky bit.
  always_comb begin
    amount = AMOUNT_W'(in_shift) + AMOUNT_W'(FRAC_W);
    if (amount < AMOUNT_MIN) begin
      amount_clamped = AMOUNT_MIN;
    end else if (amount > AMOUNT_MAX) begin
      amount_clamped = AMOUNT_MAX;
    end else begin
      amount_clamped = amount;
    end
    index = INDEX_W'(amount_clamped + AMOUNT_W'(LEFT_MAX));

    extended = {in_value, {(LEFT_MAX + 1) {1'b0}}};
    shifted = extended >>> index;
    below_mask = ~({EXTEND_W{1'b1}} << index);
    quotient = shifted[EXTEND_W-1:1];
    quotient_fits = (quotient[QUOTIENT_W-1:DATA_W] == '0) || (quotient[QUOTIENT_W-1:DATA_W] == '1);
  end

  always_ff @(posedge clk) begin
    low_q      <= quotient[DATA_W:0];
    half_q     <= shifted[0];
    sticky_q   <= |(extended & below_mask);
    fits_q     <= quotient_fits;
    negative_q <= quotient[QUOTIENT_W-1];
  end

  // ---------------------------------------------------------------------------
  // Round half to even and clip
  // ---------------------------------------------------------------------------
  assign increment = half_q && (sticky_q || low_q[0]);
  assign rounded   = ROUNDED_W'(low_q) + ROUNDED_W'({1'b0, increment});

  always_ff @(posedge clk) begin
    if (!fits_q) begin
      out_value <= negative_q ? VALUE_MIN[DATA_W-1:0] : VALUE_MAX[DATA_W-1:0];
      out_clip  <= 1'b1;
    end else if (rounded > VALUE_MAX) begin
      out_value <= VALUE_MAX[DATA_W-1:0];
      out_clip  <= 1'b1;
    end else if (rounded < VALUE_MIN) begin
      out_value <= VALUE_MIN[DATA_W-1:0];
      out_clip  <= 1'b1;
    end else begin
      out_value <= rounded[DATA_W-1:0];
      out_clip  <= 1'b0;
    end
  end

endmodule
