// =============================================================================
// aq_detect_cell_sum.sv  Sum of the final values of one cell
// =============================================================================

module aq_detect_cell_sum
  import aq_pkg::*;
#(
    parameter int VALUE_W = 30,
    parameter int SUM_W   = 43
) (
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          clear,
    input  logic                          in_valid,
    input  logic [LANES-1:0][VALUE_W-1:0] in_value,
    output logic [SUM_W-1:0]              sum,
    output logic                          busy
);

  localparam int PAIR_W = VALUE_W + 1;
  localparam int QUAD_W = VALUE_W + 2;
  localparam int BEAT_W = VALUE_W + 3;
  localparam int LOW_W = 32;
  localparam int HIGH_W = SUM_W - LOW_W;

  // ---------------------------------------------------------------------------
  // Five-lane adder tree
  // ---------------------------------------------------------------------------
  logic [        3:1] valid;
  logic [ PAIR_W-1:0] pair_low;
  logic [ PAIR_W-1:0] pair_high;
  logic [VALUE_W-1:0] single;
  logic [ QUAD_W-1:0] quad;
  logic [VALUE_W-1:0] single_delayed;
  logic [ BEAT_W-1:0] beat;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      valid <= '0;
    end else begin
      valid <= {valid[2:1], in_valid};
    end
  end

  always_ff @(posedge clk) begin
    pair_low       <= PAIR_W'(in_value[0]) + PAIR_W'(in_value[1]);
    pair_high      <= PAIR_W'(in_value[2]) + PAIR_W'(in_value[3]);
    single         <= in_value[4];
    quad           <= QUAD_W'(pair_low) + QUAD_W'(pair_high);
    single_delayed <= single;
    beat           <= BEAT_W'(quad) + BEAT_W'(single_delayed);
  end

  // ---------------------------------------------------------------------------
  // Accumulator
  // ---------------------------------------------------------------------------
  // The low 32 bits add in one stage and their carry reaches the high part a
  // clock later, to keep the wide add out of a single stage.
  logic [ LOW_W-1:0] sum_low;
  logic [HIGH_W-1:0] sum_high;
  logic [   LOW_W:0] low_next;
  logic [HIGH_W-1:0] high_addend;
  logic              high_pending;

  assign low_next = (LOW_W + 1)'(sum_low) + (LOW_W + 1)'(beat[LOW_W-1:0]);

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      sum_low      <= '0;
      sum_high     <= '0;
      high_addend  <= '0;
      high_pending <= 1'b0;
    end else begin
      if (valid[3]) begin
        sum_low <= low_next[LOW_W-1:0];
      end
      high_addend  <= valid[3] ? HIGH_W'(beat[BEAT_W-1:LOW_W]) + HIGH_W'(low_next[LOW_W]) : '0;
      high_pending <= valid[3];
      sum_high     <= sum_high + high_addend;
    end
  end

  assign sum  = {sum_high, sum_low};
  assign busy = |valid || high_pending;

endmodule
