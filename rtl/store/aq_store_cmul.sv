// =============================================================================
// aq_store_cmul.sv  Conjugate spectrum times code spectrum, rounded
// =============================================================================

module aq_store_cmul
  import aq_pkg::*;
(
    input  logic                     clk,
    input  logic signed [SPEC_W-1:0] x_re,
    input  logic signed [SPEC_W-1:0] x_im,
    input  logic signed [SPEC_W-1:0] c_re,
    input  logic signed [SPEC_W-1:0] c_im,
    output logic signed [DATA_W-1:0] y_re,
    output logic signed [DATA_W-1:0] y_im
);

  localparam int PRODUCT_W = 2 * SPEC_W;
  localparam int SUM_W = PRODUCT_W + 1;

  // |x c| <= 2^31, so dropping 13 bits leaves at most 2^18 and the result
  // never clips.
  localparam int DROP = SUM_W - DATA_W;

  // ---------------------------------------------------------------------------
  // Products
  // ---------------------------------------------------------------------------
  logic signed [PRODUCT_W-1:0] re_re;
  logic signed [PRODUCT_W-1:0] im_im;
  logic signed [PRODUCT_W-1:0] re_im;
  logic signed [PRODUCT_W-1:0] im_re;

  aq_store_mult #(
      .A_W(SPEC_W),
      .B_W(SPEC_W)
  ) u_re_re (
      .clk    (clk),
      .a      (x_re),
      .b      (c_re),
      .product(re_re)
  );

  aq_store_mult #(
      .A_W(SPEC_W),
      .B_W(SPEC_W)
  ) u_im_im (
      .clk    (clk),
      .a      (x_im),
      .b      (c_im),
      .product(im_im)
  );

  aq_store_mult #(
      .A_W(SPEC_W),
      .B_W(SPEC_W)
  ) u_re_im (
      .clk    (clk),
      .a      (x_re),
      .b      (c_im),
      .product(re_im)
  );

  aq_store_mult #(
      .A_W(SPEC_W),
      .B_W(SPEC_W)
  ) u_im_re (
      .clk    (clk),
      .a      (x_im),
      .b      (c_re),
      .product(im_re)
  );

  // ---------------------------------------------------------------------------
  // Conjugate product
  // ---------------------------------------------------------------------------
  // conj(x) c = (x_re c_re + x_im c_im) + j (x_re c_im - x_im c_re)
  logic signed [SUM_W-1:0] sum_re;
  logic signed [SUM_W-1:0] sum_im;

  always_ff @(posedge clk) begin
    sum_re <= SUM_W'(re_re) + SUM_W'(im_im);
    sum_im <= SUM_W'(re_im) - SUM_W'(im_re);
  end

  // ---------------------------------------------------------------------------
  // Round half to even
  // ---------------------------------------------------------------------------
  function automatic logic signed [DATA_W-1:0] round_even(input logic signed [SUM_W-1:0] value);
    logic signed [DATA_W-1:0] truncated;
    logic                     half;
    logic                     sticky;
    truncated = value[SUM_W-1:DROP];
    half      = value[DROP-1];
    sticky    = |value[DROP-2:0];
    return truncated + DATA_W'(half && (sticky || truncated[0]));
  endfunction

  always_ff @(posedge clk) begin
    y_re <= round_even(sum_re);
    y_im <= round_even(sum_im);
  end

endmodule
