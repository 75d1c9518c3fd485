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
  localparam int MUL_LATENCY = 3;
  localparam int LOW_W = OUT_W / 2;
  localparam int HIGH_W = OUT_W - LOW_W;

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
  logic [OUT_W-1:0] wide_rr;
  logic [OUT_W-1:0] wide_ii;
  logic [OUT_W-1:0] wide_ri;
  logic [OUT_W-1:0] wide_ir;
  logic [LOW_W:0] re_sum_low;
  logic [LOW_W:0] re_difference_low;
  logic [LOW_W:0] im_sum_low;
  logic [LOW_W:0] im_difference_low;
  logic [HIGH_W-1:0] rr_high;
  logic [HIGH_W-1:0] ii_high;
  logic [HIGH_W-1:0] ri_high;
  logic [HIGH_W-1:0] ir_high;
  logic [HIGH_W-1:0] re_sum_high;
  logic [HIGH_W-1:0] re_difference_high;
  logic [HIGH_W-1:0] im_sum_high;
  logic [HIGH_W-1:0] im_difference_high;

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
      .DEPTH(MUL_LATENCY + 1)
  ) u_bypass_delay (
      .clk     (clk),
      .in_data ({in_re, in_im, in_conjugate, in_unity}),
      .out_data({bypass_re, bypass_im, conjugate_d, unity_d})
  );

  // ---------------------------------------------------------------------------
  // Sums, low halves
  // ---------------------------------------------------------------------------
  // Both signs are formed and the conjugate flag picks one at the end. Each
  // sum is split in two halves with the carry registered in between, so that
  // no full-width add shares a stage with the select. A difference adds the
  // complement, and its low half takes the one.
  assign wide_rr = OUT_W'(product_rr);
  assign wide_ii = OUT_W'(product_ii);
  assign wide_ri = OUT_W'(product_ri);
  assign wide_ir = OUT_W'(product_ir);

  always_ff @(posedge clk) begin
    re_sum_low <= (LOW_W + 1)'(wide_rr[LOW_W-1:0]) + (LOW_W + 1)'(wide_ii[LOW_W-1:0]);
    re_difference_low <= (LOW_W + 1)'(wide_rr[LOW_W-1:0]) + {1'b0, ~wide_ii[LOW_W-1:0]} +
        (LOW_W + 1)'(1);
    im_sum_low <= (LOW_W + 1)'(wide_ir[LOW_W-1:0]) + (LOW_W + 1)'(wide_ri[LOW_W-1:0]);
    im_difference_low <= (LOW_W + 1)'(wide_ir[LOW_W-1:0]) + {1'b0, ~wide_ri[LOW_W-1:0]} +
        (LOW_W + 1)'(1);
    rr_high <= wide_rr[OUT_W-1:LOW_W];
    ii_high <= wide_ii[OUT_W-1:LOW_W];
    ri_high <= wide_ri[OUT_W-1:LOW_W];
    ir_high <= wide_ir[OUT_W-1:LOW_W];
  end

  // ---------------------------------------------------------------------------
  // Sums, high halves
  // ---------------------------------------------------------------------------
  assign re_sum_high = rr_high + ii_high + HIGH_W'(re_sum_low[LOW_W]);
  assign re_difference_high = rr_high + ~ii_high + HIGH_W'(re_difference_low[LOW_W]);
  assign im_sum_high = ir_high + ri_high + HIGH_W'(im_sum_low[LOW_W]);
  assign im_difference_high = ir_high + ~ri_high + HIGH_W'(im_difference_low[LOW_W]);

  // ---------------------------------------------------------------------------
  // Bypass and conjugate select
  // ---------------------------------------------------------------------------
  // A conjugated twiddle only flips the sign of its imaginary part.
  always_ff @(posedge clk) begin
    if (unity_d) begin
      out_re <= OUT_W'(bypass_re) <<< BYPASS_SHIFT;
      out_im <= OUT_W'(bypass_im) <<< BYPASS_SHIFT;
    end else if (conjugate_d) begin
      out_re <= {re_sum_high, re_sum_low[LOW_W-1:0]};
      out_im <= {im_difference_high, im_difference_low[LOW_W-1:0]};
    end else begin
      out_re <= {re_difference_high, re_difference_low[LOW_W-1:0]};
      out_im <= {im_sum_high, im_sum_low[LOW_W-1:0]};
    end
  end

endmodule
