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

  // The running sum is kept in carry-save form, so no stage holds a carry
  // chain longer than PART_W bits. The two words are added in three parts
  // over three clocks, and the sum settles LATENCY clocks after the last value.
  localparam int BEAT_W = VALUE_W + 3;
  localparam int PART_W = (SUM_W + 2) / 3;
  localparam int TOP_W = SUM_W - 2 * PART_W;
  localparam int LATENCY = 5;

  typedef struct packed {
    logic [SUM_W-1:0] sum_word;
    logic [SUM_W-1:0] carry_word;
  } pair_t;

  // Full adder on every bit, carries shifted to their weight
  function automatic pair_t compress(input logic [SUM_W-1:0] a, input logic [SUM_W-1:0] b,
                                     input logic [SUM_W-1:0] c);
    pair_t result;
    result.sum_word   = a ^ b ^ c;
    result.carry_word = ((a & b) | (a & c) | (b & c)) << 1;
    return result;
  endfunction

  // ---------------------------------------------------------------------------
  // Five lanes to two words
  // ---------------------------------------------------------------------------
  logic  [LATENCY:1] valid;
  pair_t             beat;
  pair_t             first_level;
  pair_t             second_level;
  pair_t             third_level;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      valid <= '0;
    end else begin
      valid <= {valid[LATENCY-1:1], in_valid};
    end
  end

  always_comb begin
    first_level  = compress(SUM_W'(in_value[0]), SUM_W'(in_value[1]), SUM_W'(in_value[2]));
    second_level = compress(first_level.sum_word, first_level.carry_word, SUM_W'(in_value[3]));
    third_level  = compress(second_level.sum_word, second_level.carry_word, SUM_W'(in_value[4]));
  end

  // A beat of five values fits BEAT_W bits, so the bits above stay zero
  always_ff @(posedge clk) begin
    beat.sum_word   <= SUM_W'(third_level.sum_word[BEAT_W-1:0]);
    beat.carry_word <= SUM_W'(third_level.carry_word[BEAT_W-1:0]);
  end

  // ---------------------------------------------------------------------------
  // Accumulator
  // ---------------------------------------------------------------------------
  pair_t running;
  pair_t partial;
  pair_t running_next;

  always_comb begin
    partial      = compress(running.sum_word, running.carry_word, beat.sum_word);
    running_next = compress(partial.sum_word, partial.carry_word, beat.carry_word);
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      running <= '0;
    end else if (valid[1]) begin
      running <= running_next;
    end
  end

  // ---------------------------------------------------------------------------
  // Carry-propagate add in three parts
  // ---------------------------------------------------------------------------
  logic [        PART_W:0] low_part;
  logic [SUM_W-PART_W-1:0] sum_rest;
  logic [SUM_W-PART_W-1:0] carry_rest;
  logic [        PART_W:0] middle_part;
  logic [      PART_W-1:0] low_held;
  logic [       TOP_W-1:0] sum_top;
  logic [       TOP_W-1:0] carry_top;
  logic [       TOP_W-1:0] top_part;

  always_ff @(posedge clk) begin
    low_part   <= (PART_W + 1)'(running.sum_word[PART_W-1:0]) +
        (PART_W + 1)'(running.carry_word[PART_W-1:0]);
    sum_rest <= running.sum_word[SUM_W-1:PART_W];
    carry_rest <= running.carry_word[SUM_W-1:PART_W];
  end

  always_ff @(posedge clk) begin
    middle_part <= (PART_W + 1)'(sum_rest[PART_W-1:0]) + (PART_W + 1)'(carry_rest[PART_W-1:0]) +
        (PART_W + 1)'(low_part[PART_W]);
    low_held <= low_part[PART_W-1:0];
    sum_top <= sum_rest[SUM_W-PART_W-1:PART_W];
    carry_top <= carry_rest[SUM_W-PART_W-1:PART_W];
  end

  assign top_part = sum_top + carry_top + TOP_W'(middle_part[PART_W]);

  always_ff @(posedge clk) begin
    sum <= {top_part, middle_part[PART_W-1:0], low_held};
  end

  assign busy = |valid;

endmodule
