// =============================================================================
// aq_xf_locate.sv  Bank and address of the points of one step
// =============================================================================

module aq_xf_locate
  import aq_pkg::pow5;
  import aq_xf_pass_pkg::*;
#(
    parameter  int N1         = 8,
    parameter  int R5_DIGITS  = 4,
    parameter  bit WRITE_SIDE = 1'b0,
    localparam int N1_W       = $clog2(N1),
    localparam int INDEX_W    = $clog2(N1 * pow5(R5_DIGITS) / 5)
) (
    input  logic                                      clk,
    input  logic                                      rst_n,
    input  logic                                      step,
    input  pass_kind_e                                kind,
    input  logic       [DIGIT_SEL_W-1:0]              digit_sel,
    input  logic       [       N1_W-1:0]              group,
    input  logic       [  R5_DIGITS-1:0][DIGIT_W-1:0] digit,
    output logic                                      valid,
    output logic       [      SLOTS-1:0]              enable,
    output logic       [      SLOTS-1:0][ BANK_W-1:0] bank,
    output logic       [      SLOTS-1:0][INDEX_W-1:0] address
);

  // ---------------------------------------------------------------------------
  // Constants
  // ---------------------------------------------------------------------------
  localparam int ROW_STRIDE = pow5(R5_DIGITS - 1);  // address step of n1
  localparam int SUM_W = 6;

  // ---------------------------------------------------------------------------
  // Stage 1: point coordinates of every slot
  // ---------------------------------------------------------------------------
  logic [ N1_W-1:0] n1_base;
  logic [ N1_W-1:0] p16_base;
  logic [ N1_W-1:0] n1_stride;
  logic [SLOTS-1:0] slot_on;

  // 16-point group g, half r sits at n1 = 8g + r
  if (N1 == 32) begin : gen_p16_base
    assign p16_base = {group[1:0], 2'b00, group[2]};
  end else begin : gen_no_p16
    assign p16_base = '0;
  end

  always_comb begin
    n1_base   = group;
    n1_stride = '0;
    case (kind)
      PASS_P8, PASS_P2: begin
        n1_base   = N1_W'({group, 2'b00});
        n1_stride = N1_W'(1);
      end
      PASS_P16: begin
        n1_base   = p16_base;
        n1_stride = N1_W'(2);
      end
      PASS_R5_LAST: begin
        // After the radix-2 pass, n1 = 2k' + q holds k1 = k' + 16q
        if (N1 == 32) n1_base = {group[N1_W-2:0], group[N1_W-1]};
      end
      default: ;
    endcase
  end

  always_comb begin
    case (kind)
      PASS_P8, PASS_P16, PASS_P2: slot_on = SLOTS_QUAD;
      PASS_R5_FIRST:              slot_on = WRITE_SIDE ? SLOTS_ALL : SLOTS_NONE;
      PASS_R5_LAST:               slot_on = WRITE_SIDE ? SLOTS_NONE : SLOTS_ALL;
      default:                    slot_on = SLOTS_ALL;
    endcase
  end

  logic                                         valid_1;
  logic [SLOTS-1:0]                             enable_1;
  logic [SLOTS-1:0][     N1_W-1:0]              n1_1;
  logic [SLOTS-1:0][R5_DIGITS-1:0][DIGIT_W-1:0] digit_1;

  always_ff @(posedge clk) begin
    if (!rst_n) valid_1 <= 1'b0;
    else valid_1 <= step;
  end

  logic [SLOTS-1:0][     N1_W-1:0]              n1_0;
  logic [SLOTS-1:0][R5_DIGITS-1:0][DIGIT_W-1:0] digit_0;

  always_comb begin
    for (int i = 0; i < SLOTS; i++) begin
      n1_0[i]    = n1_base + N1_W'(i) * n1_stride;
      digit_0[i] = digit;
      if (kind == PASS_R5_FIRST || kind == PASS_R5_MID || kind == PASS_R5_LAST) begin
        digit_0[i][digit_sel] = DIGIT_W'(i);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (step) begin
      enable_1 <= slot_on;
      n1_1     <= n1_0;
      digit_1  <= digit_0;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 2: row, column and digit sum
  // ---------------------------------------------------------------------------
  logic                          valid_2;
  logic [SLOTS-1:0]              enable_2;
  logic [SLOTS-1:0][INDEX_W-1:0] row_2;
  logic [SLOTS-1:0][INDEX_W-1:0] column_2;
  logic [SLOTS-1:0][  SUM_W-1:0] sum_2;

  always_ff @(posedge clk) begin
    if (!rst_n) valid_2 <= 1'b0;
    else valid_2 <= valid_1;
  end

  logic [SLOTS-1:0][INDEX_W-1:0] row_1;
  logic [SLOTS-1:0][INDEX_W-1:0] column_1;
  logic [SLOTS-1:0][  SUM_W-1:0] sum_1;

  always_comb begin
    for (int i = 0; i < SLOTS; i++) begin
      row_1[i]    = INDEX_W'(n1_1[i]) * INDEX_W'(ROW_STRIDE);
      column_1[i] = '0;
      sum_1[i]    = SUM_W'(n1_1[i]);
      for (int j = 1; j < R5_DIGITS; j++) begin
        column_1[i] = column_1[i] + INDEX_W'(digit_1[i][j]) * INDEX_W'(pow5(j - 1));
      end
      for (int j = 0; j < R5_DIGITS; j++) sum_1[i] = sum_1[i] + SUM_W'(digit_1[i][j]);
    end
  end

  always_ff @(posedge clk) begin
    if (valid_1) begin
      enable_2 <= enable_1;
      row_2    <= row_1;
      column_2 <= column_1;
      sum_2    <= sum_1;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 3: bank (n1 + digit sum of n2) mod 5, address n1 N2/5 + n2/5
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) valid <= 1'b0;
    else valid <= valid_2;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      enable <= '0;
    end else if (valid_2) begin
      enable <= enable_2;
    end else begin
      enable <= '0;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_2) begin
      for (int i = 0; i < SLOTS; i++) begin
        bank[i]    <= fold5(sum_2[i]);
        address[i] <= row_2[i] + column_2[i];
      end
    end
  end

endmodule
