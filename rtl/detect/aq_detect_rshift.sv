// =============================================================================
// aq_detect_rshift.sv  Two-stage right shift with convergent rounding
// =============================================================================

module aq_detect_rshift #(
    parameter int IN_W     = 40,
    parameter int OUT_W    = 40,
    parameter int AMOUNT_W = 6
) (
    input  logic                clk,
    input  logic [    IN_W-1:0] value,
    input  logic [AMOUNT_W-1:0] amount,
    output logic [   OUT_W-1:0] rounded
);

  // ---------------------------------------------------------------------------
  // Shift
  // ---------------------------------------------------------------------------
  // The value is shifted as the top half of a double-width word, so the
  // fraction comes out in the bottom half for any amount, also past IN_W.
  logic [2*IN_W-1:0] shifted;
  logic [  IN_W-1:0] truncated;
  logic              half;
  logic              sticky;

  assign shifted = {value, {IN_W{1'b0}}} >> amount;

  always_ff @(posedge clk) begin
    truncated <= shifted[2*IN_W-1:IN_W];
    half      <= shifted[IN_W-1];
    sticky    <= |shifted[IN_W-2:0];
  end

  // ---------------------------------------------------------------------------
  // Round half to even
  // ---------------------------------------------------------------------------
  logic [IN_W-1:0] sum;

  assign sum = truncated + IN_W'(half && (sticky || truncated[0]));

  // The caller sizes OUT_W so that the rounded value always fits
  if (OUT_W < IN_W) begin : gen_narrow
    /* verilator lint_off UNUSEDSIGNAL */
    logic [IN_W-1:0] sum_unused;
    /* verilator lint_on UNUSEDSIGNAL */
    assign sum_unused = sum;

    always_ff @(posedge clk) begin
      rounded <= sum[OUT_W-1:0];
    end
  end else begin : gen_same
    always_ff @(posedge clk) begin
      rounded <= sum;
    end
  end

endmodule
