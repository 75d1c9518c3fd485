// =============================================================================
// aq_store_mult.sv  Two-stage signed multiplier
// =============================================================================

module aq_store_mult #(
    parameter int A_W = 16,
    parameter int B_W = 16
) (
    input  logic                      clk,
    input  logic signed [    A_W-1:0] a,
    input  logic signed [    B_W-1:0] b,
    output logic signed [A_W+B_W-1:0] product
);

  localparam int LOW_W = B_W / 2;
  localparam int HIGH_W = B_W - LOW_W;
  localparam int PRODUCT_W = A_W + B_W;

  // ---------------------------------------------------------------------------
  // Partial products
  // ---------------------------------------------------------------------------
  // The low half of b is taken as unsigned and the high half keeps the sign,
  // so each partial product fits one stage and the sum takes the second.
  logic signed [       LOW_W:0] b_low;
  logic signed [    HIGH_W-1:0] b_high;
  logic signed [   A_W+LOW_W:0] low_product;
  logic signed [A_W+HIGH_W-1:0] high_product;

  assign b_low  = {1'b0, b[LOW_W-1:0]};
  assign b_high = b[B_W-1:LOW_W];

  always_ff @(posedge clk) begin
    low_product  <= (A_W + LOW_W + 1)'(a) * (A_W + LOW_W + 1)'(b_low);
    high_product <= (A_W + HIGH_W)'(a) * (A_W + HIGH_W)'(b_high);
  end

  // ---------------------------------------------------------------------------
  // Sum
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    product <= (PRODUCT_W'(high_product) <<< LOW_W) + PRODUCT_W'(low_product);
  end

endmodule
