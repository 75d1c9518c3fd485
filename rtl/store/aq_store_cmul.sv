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

  localparam int SUM_W = 2 * SPEC_W + 1;

  // ---------------------------------------------------------------------------
  // Conjugate product
  // ---------------------------------------------------------------------------
  // conj(x) c = (x_re c_re + x_im c_im) + j (x_re c_im - x_im c_re)
  logic [1:0][SPEC_W-1:0] re_a;
  logic [1:0][SPEC_W-1:0] re_b;
  logic [1:0][SPEC_W-1:0] im_a;
  logic [1:0][SPEC_W-1:0] im_b;
  logic signed [SUM_W-1:0] sum_re;
  logic signed [SUM_W-1:0] sum_im;

  assign re_a[0] = x_re;
  assign re_b[0] = c_re;
  assign re_a[1] = x_im;
  assign re_b[1] = c_im;
  assign im_a[0] = x_re;
  assign im_b[0] = c_im;
  assign im_a[1] = x_im;
  assign im_b[1] = c_re;

  aq_mul #(
      .A_W   (SPEC_W),
      .B_W   (SPEC_W),
      .TERMS (2),
      .NEGATE(2'b00),
      .DROP_W(0),
      .OUT_W (SUM_W)
  ) u_sum_re (
      .clk            (clk),
      .in_a           (re_a),
      .in_b           (re_b),
      .in_bypass      (1'b0),
      .in_bypass_value('0),
      .out_product    (sum_re)
  );

  aq_mul #(
      .A_W   (SPEC_W),
      .B_W   (SPEC_W),
      .TERMS (2),
      .NEGATE(2'b10),
      .DROP_W(0),
      .OUT_W (SUM_W)
  ) u_sum_im (
      .clk            (clk),
      .in_a           (im_a),
      .in_b           (im_b),
      .in_bypass      (1'b0),
      .in_bypass_value('0),
      .out_product    (sum_im)
  );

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
