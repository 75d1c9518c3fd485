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
  row_t tree[LEVELS+1][ROWS];

  always_comb begin
    row_t multiplicand;
    int   row;

    row = 0;
    for (int term = 0; term < TERMS; term++) begin
      multiplicand = row_t'($signed(in_a[term]));
      if (NEGATE[term]) multiplicand = ~multiplicand;

      for (int bit_index = 0; bit_index < B_W - 1; bit_index++) begin
        tree[0][row] = in_b[term][bit_index] ? multiplicand << bit_index : '0;
        row++;
      end
      tree[0][row] = in_b[term][B_W-1] ? ~multiplicand << (B_W - 1) : '0;
      row++;

      if (NEGATE[term]) begin
        tree[0][row] = row_t'(in_b[term][B_W-2:0]);
      end else begin
        tree[0][row] = row_t'(in_b[term][B_W-1]) << (B_W - 1);
      end
      row++;
    end

    if (ROUND_ROWS > 0) begin
      tree[0][ROWS-1] = row_t'(1) << (DROP_W - 1);
    end

    // Carry-save tree
    for (int level = 0; level < LEVELS; level++) begin
      for (int index = 0; index < ROWS; index++) begin
        tree[level+1][index] = '0;
      end

      for (int group = 0; group < rows_after(level) / 3; group++) begin
        tree[level+1][2*group] = tree[level][3*group] ^ tree[level][3*group+1] ^
            tree[level][3*group+2];
        tree[level+1][2*group+1] = ((tree[level][3*group] & tree[level][3*group+1]) |
                                    (tree[level][3*group] & tree[level][3*group+2]) |
                                    (tree[level][3*group+1] & tree[level][3*group+2])) << 1;
      end

      for (int rest = 0; rest < rows_after(level) % 3; rest++) begin
        tree[level+1][2*(rows_after(level)/3)+rest] = tree[level][3*(rows_after(level)/3)+rest];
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

  assign sum_row   = tree[LEVELS][0];
  assign carry_row = tree[LEVELS][1];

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
