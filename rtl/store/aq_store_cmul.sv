// =============================================================================
// aq_store_cmul.sv  Conjugate spectrum times code spectrum, rounded
// =============================================================================

module aq_store_cmul
  import aq_pkg::*;
#(
    parameter int LEFT_MAX = SPEC_W,
    parameter int AMOUNT_W = 5
) (
    input  logic                       clk,
    input  logic signed [  SPEC_W-1:0] x_re,
    input  logic signed [  SPEC_W-1:0] x_im,
    input  logic signed [  SPEC_W-1:0] c_re,
    input  logic signed [  SPEC_W-1:0] c_im,
    input  logic        [AMOUNT_W-1:0] amount,
    output logic signed [  DATA_W-1:0] y_re,
    output logic signed [  DATA_W-1:0] y_im,
    output logic                       overflow
);

  localparam int PRODUCT_W = 2 * SPEC_W;
  localparam int SUM_W = PRODUCT_W + 1;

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
  // Scale
  // ---------------------------------------------------------------------------
  // The result is the sum times 2^(LEFT_MAX - amount). The sum is moved up by
  // LEFT_MAX plus a guard bit, so after the right shift bit 0 is the half
  // bit and every bit that left it is ORed into sticky.
  localparam int WIDE_W = SUM_W + LEFT_MAX + 1;

  logic signed [1:0][WIDE_W-1:0] shifted;
  logic        [1:0]             shifted_sticky;
  logic        [1:0]             high_fits;

  always_comb begin
    for (int part = 0; part < 2; part++) begin
      shifted[part]        = {part == 0 ? sum_re : sum_im, {(LEFT_MAX + 1) {1'b0}}};
      shifted_sticky[part] = 1'b0;
      for (int step = 0; step < AMOUNT_W; step++) begin
        if (amount[step]) begin
          shifted_sticky[part] = shifted_sticky[part] |
              (|(shifted[part] & ((WIDE_W'(1) << (1 << step)) - 1'b1)));
          shifted[part] = $signed(shifted[part]) >>> (1 << step);
        end
      end
      high_fits[part] = shifted[part][WIDE_W-1:DATA_W+1] ==
          {(WIDE_W - DATA_W - 1) {shifted[part][DATA_W+1]}};
    end
  end

  logic signed [1:0][DATA_W:0] truncated;
  logic        [1:0]           half;
  logic        [1:0]           sticky;
  logic        [1:0]           fits;

  always_ff @(posedge clk) begin
    for (int part = 0; part < 2; part++) begin
      truncated[part] <= shifted[part][DATA_W+1:1];
      half[part]      <= shifted[part][0];
      sticky[part]    <= shifted_sticky[part];
      fits[part]      <= high_fits[part];
    end
  end

  // ---------------------------------------------------------------------------
  // Round half to even
  // ---------------------------------------------------------------------------
  logic signed [1:0][DATA_W:0] rounded;
  logic        [1:0]           part_overflow;

  always_comb begin
    for (int part = 0; part < 2; part++) begin
      rounded[part] = truncated[part] +
          (DATA_W + 1)'(half[part] && (sticky[part] || truncated[part][0]));
      part_overflow[part] = !fits[part] || rounded[part][DATA_W] != rounded[part][DATA_W-1];
    end
  end

  always_ff @(posedge clk) begin
    y_re     <= rounded[0][DATA_W-1:0];
    y_im     <= rounded[1][DATA_W-1:0];
    overflow <= |part_overflow;
  end

endmodule
