// =============================================================================
// aq_detect_scale.sv  Power mantissa to the record exponent
// =============================================================================

module aq_detect_scale
  import aq_pkg::*;
#(
    parameter int IN_W    = 42,
    parameter int DELTA_W = 13
) (
    input  logic                      clk,
    input  logic        [   IN_W-1:0] value,
    input  logic signed [DELTA_W-1:0] shift,
    output logic        [POWER_W-1:0] mant,
    output logic                      clipped
);

  localparam int AMOUNT_W = 6;
  localparam int TOP_W = $clog2(IN_W) + 1;
  localparam logic [AMOUNT_W-1:0] AMOUNT_MAX = '1;
  localparam logic signed [DELTA_W-1:0] SHIFT_MAX = DELTA_W'(AMOUNT_MAX);
  localparam logic signed [DELTA_W-1:0] SHIFT_MIN = -SHIFT_MAX;
  localparam int WORK_W = (IN_W > POWER_W) ? IN_W : POWER_W;

  function automatic logic [TOP_W-1:0] top_bit(input logic [IN_W-1:0] word);
    top_bit = '0;
    for (int bit_index = 0; bit_index < IN_W; bit_index++) begin
      if (word[bit_index]) top_bit = TOP_W'(bit_index);
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Stage 1: direction, amount and leading bit
  // ---------------------------------------------------------------------------
  // A positive shift moves the value left.
  logic                left_1;
  logic [AMOUNT_W-1:0] amount_1;
  logic [    IN_W-1:0] value_1;
  logic [   TOP_W-1:0] top_1;
  logic                nonzero_1;

  always_ff @(posedge clk) begin
    left_1 <= shift >= 0;
    if (shift > SHIFT_MAX || shift < SHIFT_MIN) amount_1 <= AMOUNT_MAX;
    else if (shift >= 0) amount_1 <= AMOUNT_W'(shift);
    else amount_1 <= AMOUNT_W'(-shift);
    value_1   <= value;
    top_1     <= top_bit(value);
    nonzero_1 <= value != '0;
  end

  // ---------------------------------------------------------------------------
  // Stages 2 and 3: left shift with overflow check, or rounded right shift
  // ---------------------------------------------------------------------------
  logic [ WORK_W-1:0] value_wide;
  // Only the low word is kept, the overflow check covers the bits above it
  /* verilator lint_off UNUSEDSIGNAL */
  logic [ WORK_W-1:0] shifted_wide;
  /* verilator lint_on UNUSEDSIGNAL */
  logic               left_2;
  logic               overflow_2;
  logic [POWER_W-1:0] shifted_2;
  logic               left_3;
  logic               overflow_3;
  logic [POWER_W-1:0] shifted_3;
  logic [   IN_W-1:0] rounded_3;

  if (WORK_W > IN_W) begin : gen_value_wide
    assign value_wide = {{(WORK_W - IN_W) {1'b0}}, value_1};
  end else begin : gen_value_same
    assign value_wide = value_1;
  end

  logic [TOP_W:0] top_reach;

  assign shifted_wide = value_wide << amount_1;
  assign top_reach    = (TOP_W + 1)'(top_1) + (TOP_W + 1)'(amount_1);

  always_ff @(posedge clk) begin
    left_2 <= left_1;
    overflow_2 <= nonzero_1 && top_reach >= (TOP_W + 1)'(POWER_W);
    shifted_2 <= shifted_wide[POWER_W-1:0];
    left_3 <= left_2;
    overflow_3 <= overflow_2;
    shifted_3 <= shifted_2;
  end

  aq_detect_rshift #(
      .IN_W    (IN_W),
      .OUT_W   (IN_W),
      .AMOUNT_W(AMOUNT_W)
  ) u_right (
      .clk    (clk),
      .value  (value_1),
      .amount (amount_1),
      .rounded(rounded_3)
  );

  // ---------------------------------------------------------------------------
  // Output and clip
  // ---------------------------------------------------------------------------
  logic right_overflow;

  if (IN_W > POWER_W) begin : gen_wide
    assign right_overflow = |rounded_3[IN_W-1:POWER_W];
  end else begin : gen_narrow
    assign right_overflow = 1'b0;
  end

  always_comb begin
    if (left_3) begin
      clipped = overflow_3;
      mant    = overflow_3 ? '1 : shifted_3;
    end else begin
      clipped = right_overflow;
      mant    = right_overflow ? '1 : POWER_W'(rounded_3);
    end
  end

endmodule
