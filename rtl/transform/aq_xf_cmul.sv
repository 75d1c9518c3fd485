// =============================================================================
// aq_xf_cmul.sv  Complex multiply by a twiddle, unit bypass
// =============================================================================

module aq_xf_cmul #(
    parameter int DATA_W = 28,
    parameter int TW_W   = aq_pkg::COEF_W,
    parameter int DROP_W = 15,
    parameter int OUT_W  = DATA_W + aq_pkg::COEF_W + 1 - DROP_W
) (
    input  logic                     clk,
    input  logic signed [DATA_W-1:0] in_re,
    input  logic signed [DATA_W-1:0] in_im,
    input  logic signed [  TW_W-1:0] in_twiddle_re,
    input  logic signed [  TW_W-1:0] in_twiddle_im,
    input  logic                     in_unity,
    output logic signed [ OUT_W-1:0] out_re,
    output logic signed [ OUT_W-1:0] out_im
);

  import aq_pkg::COEF_W;

  // Twiddles carry COEF_W-1 fraction bits, the products keep that many minus
  // DROP_W, and a bypassed value is moved to the same weight. TW_W above
  // COEF_W leaves room for +1.0, the negation of a table entry of -1.0.
  localparam int BYPASS_SHIFT = COEF_W - 1 - DROP_W;

  if (BYPASS_SHIFT < 0) begin : g_bad_drop
    $error("aq_xf_cmul: DROP_W must not exceed the twiddle fraction bits");
  end
  if (TW_W < COEF_W) begin : g_bad_twiddle_width
    $error("aq_xf_cmul: TW_W must be at least COEF_W");
  end

  logic [OUT_W-1:0] bypass_re;
  logic [OUT_W-1:0] bypass_im;
  logic [OUT_W-1:0] product_re;
  logic [OUT_W-1:0] product_im;

  assign bypass_re = OUT_W'(in_re) << BYPASS_SHIFT;
  assign bypass_im = OUT_W'(in_im) << BYPASS_SHIFT;

  // ---------------------------------------------------------------------------
  // Real part, in_re tw_re - in_im tw_im
  // ---------------------------------------------------------------------------
  aq_mul #(
      .A_W   (DATA_W),
      .B_W   (TW_W),
      .TERMS (2),
      .NEGATE(2'b10),
      .DROP_W(DROP_W),
      .OUT_W (OUT_W)
  ) u_mul_re (
      .clk            (clk),
      .in_a           ({in_im, in_re}),
      .in_b           ({in_twiddle_im, in_twiddle_re}),
      .in_bypass      (in_unity),
      .in_bypass_value(bypass_re),
      .out_product    (product_re)
  );

  // ---------------------------------------------------------------------------
  // Imaginary part, in_re tw_im + in_im tw_re
  // ---------------------------------------------------------------------------
  aq_mul #(
      .A_W   (DATA_W),
      .B_W   (TW_W),
      .TERMS (2),
      .NEGATE(2'b00),
      .DROP_W(DROP_W),
      .OUT_W (OUT_W)
  ) u_mul_im (
      .clk            (clk),
      .in_a           ({in_im, in_re}),
      .in_b           ({in_twiddle_re, in_twiddle_im}),
      .in_bypass      (in_unity),
      .in_bypass_value(bypass_im),
      .out_product    (product_im)
  );

  assign out_re = product_re;
  assign out_im = product_im;

endmodule
