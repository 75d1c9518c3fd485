// =============================================================================
// aq_mul.sv  Two-stage signed sum of products, rounded
// =============================================================================

module aq_mul #(
    parameter int A_W = 18,
    parameter int B_W = 18,
    parameter int TERMS = 1,
    parameter logic [TERMS-1:0] NEGATE = '0,
    parameter int DROP_W = 0,
    parameter int OUT_W = A_W + B_W + TERMS - 1 - DROP_W,
    parameter int LOW_W = DROP_W + (OUT_W + 4) / 5
) (
    input logic clk,

    // operands, from registers
    input logic [TERMS-1:0][A_W-1:0] in_a,
    input logic [TERMS-1:0][B_W-1:0] in_b,

    // taken instead of the product at the product register
    input logic             in_bypass,
    input logic [OUT_W-1:0] in_bypass_value,

    output logic [OUT_W-1:0] out_product
);

  // out = floor((sum of +-a b + 2^(DROP_W-1)) / 2^DROP_W) modulo 2^OUT_W. Only
  // the low SUM_W bits of the sum reach the output, so every row is kept to
  // SUM_W bits.
  localparam int SUM_W = OUT_W + DROP_W;
  localparam int HIGH_W = SUM_W - LOW_W;
  localparam int KEEP_W = LOW_W - DROP_W;
  localparam int ROUND_ROWS = (DROP_W > 0) ? 1 : 0;
  localparam int ROWS = TERMS * (B_W + 1) + ROUND_ROWS;
  localparam int LEVELS = tree_levels(ROWS);

  typedef logic [SUM_W-1:0] row_t;

  // Rows left after a number of 3:2 levels
  function automatic int rows_after(input int levels);
    int count;
    count = ROWS;
    for (int level = 0; level < levels; level++) begin
      count = count - count / 3;
    end
    return count;
  endfunction

  function automatic int tree_levels(input int rows);
    int count;
    int levels;
    count  = rows;
    levels = 0;
    while (count > 2) begin
      count = count - count / 3;
      levels++;
    end
    return levels;
  endfunction

  if (B_W < 2 || TERMS < 1 || DROP_W < 0 || OUT_W < 2 || KEEP_W < 1 || HIGH_W < 1) begin : g_bad
    $error("aq_mul: B_W must be 2 or more and LOW_W must lie above DROP_W and below the sum");
  end

  // ---------------------------------------------------------------------------
  // Partial product rows
  // ---------------------------------------------------------------------------
  // A signed b adds -2^(B_W-1) a as the complement of a plus one, and a
  // negated term multiplies the complement of a and adds b once more, since
  // -a b = ~a b + b. The two corrections of a term share one row.
  row_t partial[ROWS];

  for (genvar term = 0; term < TERMS; term++) begin : g_term
    localparam int FIRST_ROW = term * (B_W + 1);

    row_t multiplicand;

    if (NEGATE[term]) begin : g_negated
      assign multiplicand = ~row_t'($signed(in_a[term]));
    end else begin : g_plain
      assign multiplicand = row_t'($signed(in_a[term]));
    end

    for (genvar bit_index = 0; bit_index < B_W - 1; bit_index++) begin : g_bit
      row_t mask;

      assign mask = {SUM_W{in_b[term][bit_index]}};
      assign partial[FIRST_ROW+bit_index] = (multiplicand & mask) << bit_index;
    end

    row_t sign_mask;

    assign sign_mask = {SUM_W{in_b[term][B_W-1]}};
    assign partial[FIRST_ROW+B_W-1] = (~multiplicand & sign_mask) << (B_W - 1);

    if (NEGATE[term]) begin : g_negated_correction
      assign partial[FIRST_ROW+B_W] = row_t'(in_b[term][B_W-2:0]);
    end else begin : g_sign_correction
      assign partial[FIRST_ROW+B_W] = row_t'(in_b[term][B_W-1]) << (B_W - 1);
    end
  end

  if (ROUND_ROWS > 0) begin : g_round
    assign partial[ROWS-1] = row_t'(1) << (DROP_W - 1);
  end

  // ---------------------------------------------------------------------------
  // Carry-save tree
  // ---------------------------------------------------------------------------
  // Keep a generate block with its own rows for each level, and masks rather
  // than conditionals in the rows. Verilator takes one array for the whole
  // tree as circular logic, and runs a loop or a conditional, with its
  // coverage point, on every evaluation.
  for (genvar level = 0; level <= LEVELS; level++) begin : g_level
    row_t row[rows_after(level)];

    if (level == 0) begin : g_partial
      assign row = partial;
    end else begin : g_adder
      localparam int ABOVE = rows_after(level - 1);
      localparam int GROUPS = ABOVE / 3;

      for (genvar group = 0; group < GROUPS; group++) begin : g_group
        row_t first;
        row_t second;
        row_t third;

        assign first = g_level[level-1].row[3*group];
        assign second = g_level[level-1].row[3*group+1];
        assign third = g_level[level-1].row[3*group+2];

        assign row[2*group] = first ^ second ^ third;
        assign row[2*group+1] = ((first & second) | (first & third) | (second & third)) << 1;
      end

      for (genvar rest = 0; rest < ABOVE % 3; rest++) begin : g_rest
        assign row[2*GROUPS+rest] = g_level[level-1].row[3*GROUPS+rest];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 1: tree and low half of the final add
  // ---------------------------------------------------------------------------
  row_t              sum_row;
  row_t              carry_row;
  logic [  KEEP_W:0] low_s1;
  logic [HIGH_W-1:0] sum_high_s1;
  logic [HIGH_W-1:0] carry_high_s1;
  logic              bypass_s1;
  logic [ OUT_W-1:0] bypass_value_s1;

  assign sum_row   = g_level[LEVELS].row[0];
  assign carry_row = g_level[LEVELS].row[1];

  // Bits below DROP_W only feed the carry, so they are not kept
  always_ff @(posedge clk) begin
    low_s1 <= (KEEP_W + 1)'(((LOW_W + 1)'(sum_row[LOW_W-1:0]) +
                             (LOW_W + 1)'(carry_row[LOW_W-1:0])) >> DROP_W);
    sum_high_s1 <= sum_row[SUM_W-1:LOW_W];
    carry_high_s1 <= carry_row[SUM_W-1:LOW_W];
    bypass_s1 <= in_bypass;
    bypass_value_s1 <= in_bypass_value;
  end

  // ---------------------------------------------------------------------------
  // Stage 2: high half and product register
  // ---------------------------------------------------------------------------
  logic [OUT_W-1:0] total;

  assign total = {sum_high_s1 + carry_high_s1 + HIGH_W'(low_s1[KEEP_W]), low_s1[KEEP_W-1:0]};

  always_ff @(posedge clk) begin
    out_product <= bypass_s1 ? bypass_value_s1 : total;
  end

endmodule
