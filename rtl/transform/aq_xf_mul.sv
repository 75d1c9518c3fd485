// =============================================================================
// aq_xf_mul.sv  Two-stage signed multiplier with rounded product
// =============================================================================

module aq_xf_mul #(
    parameter int DATA_W = 24,
    parameter int DROP_W = 12,
    parameter int OUT_W  = DATA_W + aq_pkg::COEF_W - DROP_W
) (
    input  logic                             clk,
    input  logic signed [        DATA_W-1:0] in_data,
    input  logic signed [aq_pkg::COEF_W-1:0] in_coef,
    output logic signed [         OUT_W-1:0] out_product
);

  import aq_pkg::COEF_W;

  // The coefficient is split in a signed high and an unsigned low part, so
  // that each stage holds a short multiply or one add. The low partial product
  // is floored to the high part's weight and the rounding constant joins the
  // final add, which keeps the result exact for DROP_W >= 10:
  // out = floor((in_data * in_coef + 2^(DROP_W-1)) / 2^DROP_W).
  localparam int SPLIT_W = 9;
  localparam int HIGH_COEF_W = COEF_W - SPLIT_W;
  localparam int HIGH_W = DATA_W + HIGH_COEF_W;
  localparam int LOW_W = DATA_W + SPLIT_W + 2;
  localparam int LOW_KEEP_W = LOW_W - SPLIT_W;
  localparam int SUM_W = HIGH_W + 1;
  localparam int ROUND_HALF = 1 << (DROP_W - 1 - SPLIT_W);

  if (DROP_W <= SPLIT_W || DROP_W > 30) begin : g_bad_drop
    $error("aq_xf_mul: DROP_W must lie in 10 .. 30");
  end

  logic signed [HIGH_COEF_W-1:0] coef_high;
  logic signed [SPLIT_W:0] coef_low;
  logic signed [HIGH_W-1:0] partial_high;
  logic signed [LOW_KEEP_W-1:0] partial_low;

  assign coef_high = in_coef[COEF_W-1:SPLIT_W];
  assign coef_low  = {1'b0, in_coef[SPLIT_W-1:0]};

  // Partial products
  always_ff @(posedge clk) begin
    partial_high <= HIGH_W'(in_data) * HIGH_W'(coef_high);
    partial_low  <= LOW_KEEP_W'((LOW_W'(in_data) * LOW_W'(coef_low)) >>> SPLIT_W);
  end

  // Sum and scale
  always_ff @(posedge clk) begin
    out_product <= OUT_W'((SUM_W'(partial_high) + SUM_W'(partial_low) + SUM_W'(ROUND_HALF)) >>>
                          (DROP_W - SPLIT_W));
  end

endmodule
