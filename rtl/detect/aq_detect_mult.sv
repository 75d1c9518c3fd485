// =============================================================================
// aq_detect_mult.sv  Three-stage signed multiplier
// =============================================================================

module aq_detect_mult #(
    parameter int A_W = 20,
    parameter int B_W = 20
) (
    input  logic                      clk,
    input  logic signed [    A_W-1:0] a,
    input  logic signed [    B_W-1:0] b,
    output logic signed [A_W+B_W-1:0] product
);

  // b is cut into three unsigned pieces of PIECE_W bits and a signed top piece
  localparam int PIECE_W = (B_W + 3) / 4;
  localparam int TOP_W = B_W - 3 * PIECE_W;
  localparam int PRODUCT_W = A_W + B_W;
  localparam int PARTIAL_W = A_W + PIECE_W + 1;
  localparam int PAIR_W = PARTIAL_W + PIECE_W;
  localparam int UPPER_W = PRODUCT_W - 2 * PIECE_W;

  if (TOP_W < 1) begin : gen_width_check
    $error("aq_detect_mult: B_W leaves no top piece");
  end

  // ---------------------------------------------------------------------------
  // Stage 1: partial products
  // ---------------------------------------------------------------------------
  logic signed [PIECE_W:0] piece[4];
  logic signed [PARTIAL_W-1:0] partial[4];

  always_comb begin
    for (int number = 0; number < 3; number++) begin
      piece[number] = {1'b0, b[number*PIECE_W+:PIECE_W]};
    end
    piece[3] = (PIECE_W + 1)'(signed'(b[B_W-1:3*PIECE_W]));
  end

  always_ff @(posedge clk) begin
    for (int number = 0; number < 4; number++) begin
      partial[number] <= PARTIAL_W'(a) * PARTIAL_W'(piece[number]);
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 2: pairs
  // ---------------------------------------------------------------------------
  // The low bits of the lower partial of a pair pass by the add. The high pair
  // is a times the upper half of b, which fits UPPER_W bits.
  logic signed [ PAIR_W-1:0] low_pair;
  logic signed [UPPER_W-1:0] high_pair;

  always_ff @(posedge clk) begin
    low_pair  <= {partial[1] + (partial[0] >>> PIECE_W), partial[0][PIECE_W-1:0]};
    high_pair <= UPPER_W'({partial[3] + (partial[2] >>> PIECE_W), partial[2][PIECE_W-1:0]});
  end

  // ---------------------------------------------------------------------------
  // Stage 3: sum
  // ---------------------------------------------------------------------------
  logic signed [UPPER_W-1:0] upper;

  assign upper = high_pair + UPPER_W'(low_pair >>> (2 * PIECE_W));

  always_ff @(posedge clk) begin
    product <= {upper, low_pair[2*PIECE_W-1:0]};
  end

endmodule
