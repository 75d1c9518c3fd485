// =============================================================================
// aq_xf_wino5.sv  Five-point Winograd DFT core, unrounded
// =============================================================================

module aq_xf_wino5 #(
    parameter int IN_W   = aq_pkg::DATA_W,
    parameter int FRAC_W = 5,
    parameter int OUT_W  = IN_W + 3 + FRAC_W
) (
    input  logic                  clk,
    input  logic [4:0][ IN_W-1:0] in_re,
    input  logic [4:0][ IN_W-1:0] in_im,
    output logic [4:0][OUT_W-1:0] out_re,
    output logic [4:0][OUT_W-1:0] out_im
);

  import aq_pkg::COEF_W;

  localparam int RE = 0;
  localparam int IM = 1;

  // u = 2 pi / 5. Each constant c is applied as c = base + residue, with the
  // base a sum of powers of two and the residue a small 18-bit code with many
  // fraction bits, so the constant error stays below 2^-22.
  //   (cos u - cos 2u) / 2 = 1/2 + COEF_COS_DIFF
  //   sin u                = 1 + COEF_SIN
  //   sin u + sin 2u       = 3/2 + COEF_SIN_SUM
  //   sin 2u - sin u       = -3/8 + COEF_SIN_DIFF
  localparam logic signed [COEF_W-1:0] COEF_COS_DIFF = 18'sd123768;  // 2^-21
  localparam logic signed [COEF_W-1:0] COEF_SIN = -18'sd102642;  // 2^-21
  localparam logic signed [COEF_W-1:0] COEF_SIN_SUM = 18'sd81457;  // 2^-21
  localparam logic signed [COEF_W-1:0] COEF_SIN_DIFF = 18'sd98388;  // 2^-23
  localparam int COEF_COS_DIFF_FRAC = 21;
  localparam int COEF_SIN_FRAC = 21;
  localparam int COEF_SIN_SUM_FRAC = 21;
  localparam int COEF_SIN_DIFF_FRAC = 23;

  localparam int W1 = IN_W + 1;
  localparam int W2 = IN_W + 2;
  localparam int W3 = IN_W + 3;
  localparam int WIDE_W = IN_W + 6;
  localparam int ACC_W = IN_W + 3 + FRAC_W;
  localparam int COS_DIFF_W = W2 + COEF_W - (COEF_COS_DIFF_FRAC - FRAC_W);
  localparam int SIN_W = W2 + COEF_W - (COEF_SIN_FRAC - FRAC_W);
  localparam int SIN_SUM_W = W1 + COEF_W - (COEF_SIN_SUM_FRAC - FRAC_W);
  localparam int SIN_DIFF_W = W1 + COEF_W - (COEF_SIN_DIFF_FRAC - FRAC_W);

  if (FRAC_W < 3 || OUT_W < ACC_W) begin : g_bad_width
    $error("aq_xf_wino5: FRAC_W must be at least 3 and OUT_W at least IN_W + 3 + FRAC_W");
  end

  logic signed [IN_W-1:0] x[2][5];

  logic signed [IN_W-1:0] x0_s1[2];
  logic signed [W1-1:0] t1[2];
  logic signed [W1-1:0] t2[2];
  logic signed [W1-1:0] t3[2];
  logic signed [W1-1:0] t4[2];

  logic signed [IN_W-1:0] x0_s2[2];
  logic signed [W2-1:0] t5[2];
  logic signed [W2-1:0] t12[2];
  logic signed [W2-1:0] t34[2];
  logic signed [W3-1:0] t3_triple[2];
  logic signed [W3-1:0] t4_triple[2];

  logic signed [W3-1:0] sum_s3[2];
  logic signed [WIDE_W-1:0] base_s3[2];
  logic signed [W2-1:0] t12_s3[2];
  logic signed [WIDE_W-1:0] y1[2];
  logic signed [WIDE_W-1:0] y2[2];

  logic signed [COS_DIFF_W-1:0] r2[2];
  logic signed [SIN_W-1:0] r3[2];
  logic signed [SIN_SUM_W-1:0] r4[2];
  logic signed [SIN_DIFF_W-1:0] r5[2];

  logic signed [W3-1:0] sum_s4[2];
  logic signed [WIDE_W-1:0] w1[2];
  logic signed [WIDE_W-1:0] w2[2];
  logic signed [ACC_W-1:0] v1_part[2];
  logic signed [ACC_W-1:0] v2_part[2];

  logic signed [W3-1:0] sum_s5[2];
  logic signed [ACC_W-1:0] s1[2];
  logic signed [ACC_W-1:0] s2[2];
  logic signed [ACC_W-1:0] v1[2];
  logic signed [ACC_W-1:0] v2[2];

  always_comb begin
    for (int n = 0; n < 5; n++) begin
      x[RE][n] = in_re[n];
      x[IM][n] = in_im[n];
    end
  end

  // ---------------------------------------------------------------------------
  // Input sums
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    for (int part = 0; part < 2; part++) begin
      x0_s1[part] <= x[part][0];
      t1[part]    <= W1'(x[part][1]) + W1'(x[part][4]);
      t2[part]    <= W1'(x[part][2]) + W1'(x[part][3]);
      t3[part]    <= W1'(x[part][1]) - W1'(x[part][4]);
      t4[part]    <= W1'(x[part][3]) - W1'(x[part][2]);
    end
  end

  always_ff @(posedge clk) begin
    for (int part = 0; part < 2; part++) begin
      x0_s2[part]     <= x0_s1[part];
      t5[part]        <= W2'(t1[part]) + W2'(t2[part]);
      t12[part]       <= W2'(t1[part]) - W2'(t2[part]);
      t34[part]       <= W2'(t3[part]) + W2'(t4[part]);
      t3_triple[part] <= (W3'(t3[part]) <<< 1) + W3'(t3[part]);
      t4_triple[part] <= (W3'(t4[part]) <<< 1) + W3'(t4[part]);
    end
  end

  // ---------------------------------------------------------------------------
  // Power-of-two parts of the constants
  // ---------------------------------------------------------------------------
  // w1, w2 = 4 (x0 - t5/4 +- t12/2), y1 = 2 (t34 - 3/2 t4), y2 = 8 (t34 - 3/8 t3),
  // built while the products form, with one add per stage. 3 t3 and 3 t4 are
  // formed with t34, so that y1 and y2 are ready with r4 and r5.
  always_ff @(posedge clk) begin
    for (int part = 0; part < 2; part++) begin
      sum_s3[part]  <= W3'(x0_s2[part]) + W3'(t5[part]);
      base_s3[part] <= (WIDE_W'(x0_s2[part]) <<< 2) - WIDE_W'(t5[part]);
      t12_s3[part]  <= t12[part];
      y1[part]      <= (WIDE_W'(t34[part]) <<< 1) - WIDE_W'(t4_triple[part]);
      y2[part]      <= (WIDE_W'(t34[part]) <<< 3) - WIDE_W'(t3_triple[part]);
    end
  end

  always_ff @(posedge clk) begin
    for (int part = 0; part < 2; part++) begin
      sum_s4[part] <= sum_s3[part];
      w1[part]     <= base_s3[part] + (WIDE_W'(t12_s3[part]) <<< 1);
      w2[part]     <= base_s3[part] - (WIDE_W'(t12_s3[part]) <<< 1);
    end
  end

  // ---------------------------------------------------------------------------
  // Residue products
  // ---------------------------------------------------------------------------
  // r4 and r5 start from t4 and t3 one clock ahead of r2 and r3.
  for (genvar part = 0; part < 2; part++) begin : g_part
    aq_mul #(
        .A_W   (W2),
        .B_W   (COEF_W),
        .DROP_W(COEF_COS_DIFF_FRAC - FRAC_W),
        .OUT_W (COS_DIFF_W)
    ) u_mul_cos_diff (
        .clk            (clk),
        .in_a           (t12[part]),
        .in_b           (COEF_COS_DIFF),
        .in_bypass      (1'b0),
        .in_bypass_value('0),
        .out_product    (r2[part])
    );

    aq_mul #(
        .A_W   (W2),
        .B_W   (COEF_W),
        .DROP_W(COEF_SIN_FRAC - FRAC_W),
        .OUT_W (SIN_W)
    ) u_mul_sin (
        .clk            (clk),
        .in_a           (t34[part]),
        .in_b           (COEF_SIN),
        .in_bypass      (1'b0),
        .in_bypass_value('0),
        .out_product    (r3[part])
    );

    aq_mul #(
        .A_W   (W1),
        .B_W   (COEF_W),
        .DROP_W(COEF_SIN_SUM_FRAC - FRAC_W),
        .OUT_W (SIN_SUM_W)
    ) u_mul_sin_sum (
        .clk            (clk),
        .in_a           (t4[part]),
        .in_b           (COEF_SIN_SUM),
        .in_bypass      (1'b0),
        .in_bypass_value('0),
        .out_product    (r4[part])
    );

    aq_mul #(
        .A_W   (W1),
        .B_W   (COEF_W),
        .DROP_W(COEF_SIN_DIFF_FRAC - FRAC_W),
        .OUT_W (SIN_DIFF_W)
    ) u_mul_sin_diff (
        .clk            (clk),
        .in_a           (t3[part]),
        .in_b           (COEF_SIN_DIFF),
        .in_bypass      (1'b0),
        .in_bypass_value('0),
        .out_product    (r5[part])
    );
  end

  // ---------------------------------------------------------------------------
  // Real and imaginary terms
  // ---------------------------------------------------------------------------
  // r4 and r5 come one clock ahead of r2 and r3, so each three-term sum is
  // split over two stages with one add each.
  always_ff @(posedge clk) begin
    for (int part = 0; part < 2; part++) begin
      v1_part[part] <= (ACC_W'(y1[part]) <<< (FRAC_W - 1)) - ACC_W'(r4[part]);
      v2_part[part] <= (ACC_W'(y2[part]) <<< (FRAC_W - 3)) + ACC_W'(r5[part]);
    end
  end

  always_ff @(posedge clk) begin
    for (int part = 0; part < 2; part++) begin
      sum_s5[part] <= sum_s4[part];
      s1[part]     <= (ACC_W'(w1[part]) <<< (FRAC_W - 2)) + ACC_W'(r2[part]);
      s2[part]     <= (ACC_W'(w2[part]) <<< (FRAC_W - 2)) - ACC_W'(r2[part]);
      v1[part]     <= v1_part[part] + ACC_W'(r3[part]);
      v2[part]     <= v2_part[part] + ACC_W'(r3[part]);
    end
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  // X1, X4 = s1 -+ j v1 and X2, X3 = s2 -+ j v2
  always_ff @(posedge clk) begin
    out_re[0] <= OUT_W'(sum_s5[RE]) <<< FRAC_W;
    out_im[0] <= OUT_W'(sum_s5[IM]) <<< FRAC_W;
    out_re[1] <= OUT_W'(s1[RE]) + OUT_W'(v1[IM]);
    out_im[1] <= OUT_W'(s1[IM]) - OUT_W'(v1[RE]);
    out_re[4] <= OUT_W'(s1[RE]) - OUT_W'(v1[IM]);
    out_im[4] <= OUT_W'(s1[IM]) + OUT_W'(v1[RE]);
    out_re[2] <= OUT_W'(s2[RE]) + OUT_W'(v2[IM]);
    out_im[2] <= OUT_W'(s2[IM]) - OUT_W'(v2[RE]);
    out_re[3] <= OUT_W'(s2[RE]) - OUT_W'(v2[IM]);
    out_im[3] <= OUT_W'(s2[IM]) + OUT_W'(v2[RE]);
  end

endmodule
