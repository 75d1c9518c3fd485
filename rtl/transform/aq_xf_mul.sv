// =============================================================================
// aq_xf_mul.sv  Three-stage signed multiplier with rounded product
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

  // out = floor((in_data * in_coef + 2^(DROP_W-1)) / 2^DROP_W), kept to OUT_W
  // bits. Only the low SUM_W bits of the product reach the output, so the
  // whole datapath works modulo 2^SUM_W. One row per coefficient bit plus a
  // constant row go through a carry-save tree in the first stage, and the
  // final add is split at LOW_W with the carry registered in between.
  localparam int SUM_W = DROP_W + OUT_W;
  localparam int ROWS = COEF_W + 1;
  localparam int LEVELS = tree_levels(ROWS);
  localparam int LOW_W = (SUM_W / 2 > DROP_W) ? SUM_W / 2 : DROP_W + 1;
  localparam int HIGH_W = SUM_W - LOW_W;
  localparam int KEEP_W = LOW_W - DROP_W;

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

  if (DROP_W < 1 || DROP_W > 30 || OUT_W < 2 || HIGH_W < 1) begin : g_bad_width
    $error("aq_xf_mul: DROP_W must lie in 1 .. 30 and OUT_W must be at least 2");
  end

  row_t data_wide;
  row_t tree[LEVELS+1][ROWS];
  row_t sum_s1;
  row_t carry_s1;
  logic [KEEP_W:0] low_s2;
  logic [HIGH_W-1:0] sum_high_s2;
  logic [HIGH_W-1:0] carry_high_s2;

  // ---------------------------------------------------------------------------
  // Partial product rows and carry-save tree
  // ---------------------------------------------------------------------------
  // The sign row adds -2^(COEF_W-1) in_data as the complement plus one, and
  // the one joins the rounding constant in the last row.
  assign data_wide = SUM_W'(in_data);

  always_comb begin
    for (int bit_index = 0; bit_index < COEF_W - 1; bit_index++) begin
      tree[0][bit_index] = in_coef[bit_index] ? data_wide << bit_index : '0;
    end
    tree[0][COEF_W-1] = in_coef[COEF_W-1] ? ~data_wide << (COEF_W - 1) : '0;
    tree[0][COEF_W]   = (row_t'(in_coef[COEF_W-1]) << (COEF_W - 1)) + (row_t'(1) << (DROP_W - 1));

    for (int level = 0; level < LEVELS; level++) begin
      for (int row = 0; row < ROWS; row++) begin
        tree[level+1][row] = '0;
      end

      // 3:2 groups
      for (int group = 0; group < rows_after(level) / 3; group++) begin
        tree[level+1][2*group] = tree[level][3*group] ^ tree[level][3*group+1] ^
            tree[level][3*group+2];
        tree[level+1][2*group+1] = ((tree[level][3*group] & tree[level][3*group+1]) |
                                    (tree[level][3*group] & tree[level][3*group+2]) |
                                    (tree[level][3*group+1] & tree[level][3*group+2])) << 1;
      end

      // Rows left over pass through
      for (int rest = 0; rest < rows_after(level) % 3; rest++) begin
        tree[level+1][2*(rows_after(level)/3)+rest] = tree[level][3*(rows_after(level)/3)+rest];
      end
    end
  end

  always_ff @(posedge clk) begin
    sum_s1   <= tree[LEVELS][0];
    carry_s1 <= tree[LEVELS][1];
  end

  // ---------------------------------------------------------------------------
  // Low half add
  // ---------------------------------------------------------------------------
  // Bits below DROP_W only feed the carry, so they are not kept.
  always_ff @(posedge clk) begin
    low_s2 <= (KEEP_W + 1)'(((LOW_W + 1)'(sum_s1[LOW_W-1:0]) +
                             (LOW_W + 1)'(carry_s1[LOW_W-1:0])) >> DROP_W);
    sum_high_s2 <= sum_s1[SUM_W-1:LOW_W];
    carry_high_s2 <= carry_s1[SUM_W-1:LOW_W];
  end

  // ---------------------------------------------------------------------------
  // High half add
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    out_product <= {sum_high_s2 + carry_high_s2 + HIGH_W'(low_s2[KEEP_W]), low_s2[KEEP_W-1:0]};
  end

endmodule
