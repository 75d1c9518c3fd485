// =============================================================================
// aq_xf_cmul.sv  Complex multiply by a twiddle, unit bypass
// =============================================================================

module aq_xf_cmul #(
    parameter int DATA_W = 28,
    parameter int DROP_W = 15,
    parameter int OUT_W  = DATA_W + aq_pkg::COEF_W + 1 - DROP_W
) (
    input  logic                             clk,
    input  logic signed [        DATA_W-1:0] in_re,
    input  logic signed [        DATA_W-1:0] in_im,
    input  logic signed [aq_pkg::COEF_W-1:0] in_twiddle_re,
    input  logic signed [aq_pkg::COEF_W-1:0] in_twiddle_im,
    input  logic                             in_conjugate,
    input  logic                             in_unity,
    output logic signed [         OUT_W-1:0] out_re,
    output logic signed [         OUT_W-1:0] out_im
);

  import aq_pkg::COEF_W;

  localparam int PRODUCT_W = DATA_W + COEF_W - DROP_W;
  localparam int MUL_LATENCY = 2;

  // Twiddles carry COEF_W-1 fraction bits, the products keep that many minus
  // DROP_W, and a bypassed value is moved to the same weight.
  localparam int BYPASS_SHIFT = COEF_W - 1 - DROP_W;

  if (BYPASS_SHIFT < 0) begin : g_bad_drop
    $error("aq_xf_cmul: DROP_W must not exceed the twiddle fraction bits");
  end

  logic signed [PRODUCT_W-1:0] product_rr;
  logic signed [PRODUCT_W-1:0] product_ii;
  logic signed [PRODUCT_W-1:0] product_ri;
  logic signed [PRODUCT_W-1:0] product_ir;
  logic signed [DATA_W-1:0] bypass_re;
  logic signed [DATA_W-1:0] bypass_im;
  logic conjugate_d;
  logic unity_d;

  // ---------------------------------------------------------------------------
  // Products
  // ---------------------------------------------------------------------------
  aq_xf_mul #(
      .DATA_W(DATA_W),
      .DROP_W(DROP_W),
      .OUT_W (PRODUCT_W)
  ) u_mul_rr (
      .clk        (clk),
      .in_data    (in_re),
      .in_coef    (in_twiddle_re),
      .out_product(product_rr)
  );

  aq_xf_mul #(
      .DATA_W(DATA_W),
      .DROP_W(DROP_W),
      .OUT_W (PRODUCT_W)
  ) u_mul_ii (
      .clk        (clk),
      .in_data    (in_im),
      .in_coef    (in_twiddle_im),
      .out_product(product_ii)
  );

  aq_xf_mul #(
      .DATA_W(DATA_W),
      .DROP_W(DROP_W),
      .OUT_W (PRODUCT_W)
  ) u_mul_ri (
      .clk        (clk),
      .in_data    (in_re),
      .in_coef    (in_twiddle_im),
      .out_product(product_ri)
  );

  aq_xf_mul #(
      .DATA_W(DATA_W),
      .DROP_W(DROP_W),
      .OUT_W (PRODUCT_W)
  ) u_mul_ir (
      .clk        (clk),
      .in_data    (in_im),
      .in_coef    (in_twiddle_re),
      .out_product(product_ir)
  );

  // ---------------------------------------------------------------------------
  // Bypass and conjugate flags
  // ---------------------------------------------------------------------------
  aq_xf_delay #(
      .WIDTH(2 * DATA_W + 2),
      .DEPTH(MUL_LATENCY)
  ) u_bypass_delay (
      .clk     (clk),
      .in_data ({in_re, in_im, in_conjugate, in_unity}),
      .out_data({bypass_re, bypass_im, conjugate_d, unity_d})
  );

  // ---------------------------------------------------------------------------
  // Sums
  // ---------------------------------------------------------------------------
  // A conjugated twiddle only flips the sign of its imaginary part, which is
  // folded into the add and subtract here.
  always_ff @(posedge clk) begin
    if (unity_d) begin
      out_re <= OUT_W'(bypass_re) <<< BYPASS_SHIFT;
      out_im <= OUT_W'(bypass_im) <<< BYPASS_SHIFT;
    end else if (conjugate_d) begin
      out_re <= OUT_W'(product_rr) + OUT_W'(product_ii);
      out_im <= OUT_W'(product_ir) - OUT_W'(product_ri);
    end else begin
      out_re <= OUT_W'(product_rr) - OUT_W'(product_ii);
      out_im <= OUT_W'(product_ir) + OUT_W'(product_ri);
    end
  end

endmodule
