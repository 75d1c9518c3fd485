// =============================================================================
// aq_xf_wino8.sv  Eight-point Winograd DFT core, unrounded
// =============================================================================

module aq_xf_wino8 #(
    parameter int IN_W   = aq_pkg::DATA_W,
    parameter int FRAC_W = 5,
    parameter int OUT_W  = IN_W + 4 + FRAC_W
) (
    input  logic                  clk,
    input  logic [7:0][ IN_W-1:0] in_re,
    input  logic [7:0][ IN_W-1:0] in_im,
    output logic [7:0][OUT_W-1:0] out_re,
    output logic [7:0][OUT_W-1:0] out_im
);

  import aq_pkg::COEF_W;

  localparam int RE = 0;
  localparam int IM = 1;

  // cos(pi/4) with 17 fraction bits
  localparam logic signed [COEF_W-1:0] COEF_HALF_ROOT2 = 18'sd92682;
  localparam int COEF_FRAC = 17;

  localparam int W1 = IN_W + 1;
  localparam int W2 = IN_W + 2;
  localparam int W3 = IN_W + 3;
  localparam int PRODUCT_W = W2 + FRAC_W;
  localparam int ACC_W = IN_W + 3 + FRAC_W;
  localparam int SUM_W = IN_W + 4 + FRAC_W;

  if (OUT_W < SUM_W) begin : g_bad_width
    $error("aq_xf_wino8: OUT_W must be at least IN_W + 4 + FRAC_W");
  end

  logic signed [IN_W-1:0] x[2][8];

  logic signed [W1-1:0] a[2][4];
  logic signed [W1-1:0] b[2][4];

  logic signed [W2-1:0] e0[2];
  logic signed [W2-1:0] e1[2];
  logic signed [W2-1:0] e2[2];
  logic signed [W2-1:0] e3[2];
  logic signed [W2-1:0] f[2];
  logic signed [W2-1:0] g[2];
  logic signed [W1-1:0] b0_s2[2];
  logic signed [W1-1:0] b2_s2[2];

  logic signed [W3-1:0] even_s3[2][4];
  logic signed [W1-1:0] b0_s3[2];
  logic signed [W1-1:0] b2_s3[2];

  logic signed [W3-1:0] even_s4[2][4];
  logic signed [W1-1:0] b0_s4[2];
  logic signed [W1-1:0] b2_s4[2];
  logic signed [PRODUCT_W-1:0] p[2];
  logic signed [PRODUCT_W-1:0] q[2];

  logic signed [W3-1:0] even_s5[2][4];
  logic signed [ACC_W-1:0] h0[2];
  logic signed [ACC_W-1:0] h1[2];
  logic signed [ACC_W-1:0] k0[2];
  logic signed [ACC_W-1:0] k1[2];

  always_comb begin
    for (int n = 0; n < 8; n++) begin
      x[RE][n] = in_re[n];
      x[IM][n] = in_im[n];
    end
  end

  // ---------------------------------------------------------------------------
  // Radix-2 split
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    for (int part = 0; part < 2; part++) begin
      for (int n = 0; n < 4; n++) begin
        a[part][n] <= W1'(x[part][n]) + W1'(x[part][n+4]);
        b[part][n] <= W1'(x[part][n]) - W1'(x[part][n+4]);
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int part = 0; part < 2; part++) begin
      e0[part]    <= W2'(a[part][0]) + W2'(a[part][2]);
      e1[part]    <= W2'(a[part][0]) - W2'(a[part][2]);
      e2[part]    <= W2'(a[part][1]) + W2'(a[part][3]);
      e3[part]    <= W2'(a[part][1]) - W2'(a[part][3]);
      f[part]     <= W2'(b[part][1]) - W2'(b[part][3]);
      g[part]     <= W2'(b[part][1]) + W2'(b[part][3]);
      b0_s2[part] <= b[part][0];
      b2_s2[part] <= b[part][2];
    end
  end

  // ---------------------------------------------------------------------------
  // Even outputs
  // ---------------------------------------------------------------------------
  // X0, X4 = e0 +- e2 and X2, X6 = e1 -+ j e3
  always_ff @(posedge clk) begin
    even_s3[RE][0] <= W3'(e0[RE]) + W3'(e2[RE]);
    even_s3[IM][0] <= W3'(e0[IM]) + W3'(e2[IM]);
    even_s3[RE][2] <= W3'(e0[RE]) - W3'(e2[RE]);
    even_s3[IM][2] <= W3'(e0[IM]) - W3'(e2[IM]);
    even_s3[RE][1] <= W3'(e1[RE]) + W3'(e3[IM]);
    even_s3[IM][1] <= W3'(e1[IM]) - W3'(e3[RE]);
    even_s3[RE][3] <= W3'(e1[RE]) - W3'(e3[IM]);
    even_s3[IM][3] <= W3'(e1[IM]) + W3'(e3[RE]);
    b0_s3 <= b0_s2;
    b2_s3 <= b2_s2;
  end

  always_ff @(posedge clk) begin
    even_s4 <= even_s3;
    even_s5 <= even_s4;
    b0_s4   <= b0_s3;
    b2_s4   <= b2_s3;
  end

  // ---------------------------------------------------------------------------
  // Odd outputs
  // ---------------------------------------------------------------------------
  for (genvar part = 0; part < 2; part++) begin : g_part
    aq_mul #(
        .A_W   (W2),
        .B_W   (COEF_W),
        .DROP_W(COEF_FRAC - FRAC_W),
        .OUT_W (PRODUCT_W)
    ) u_mul_f (
        .clk            (clk),
        .in_a           (f[part]),
        .in_b           (COEF_HALF_ROOT2),
        .in_bypass      (1'b0),
        .in_bypass_value('0),
        .out_product    (p[part])
    );

    aq_mul #(
        .A_W   (W2),
        .B_W   (COEF_W),
        .DROP_W(COEF_FRAC - FRAC_W),
        .OUT_W (PRODUCT_W)
    ) u_mul_g (
        .clk            (clk),
        .in_a           (g[part]),
        .in_b           (COEF_HALF_ROOT2),
        .in_bypass      (1'b0),
        .in_bypass_value('0),
        .out_product    (q[part])
    );
  end

  always_ff @(posedge clk) begin
    for (int part = 0; part < 2; part++) begin
      h0[part] <= (ACC_W'(b0_s4[part]) <<< FRAC_W) + ACC_W'(p[part]);
      h1[part] <= (ACC_W'(b0_s4[part]) <<< FRAC_W) - ACC_W'(p[part]);
      k0[part] <= (ACC_W'(b2_s4[part]) <<< FRAC_W) + ACC_W'(q[part]);
      k1[part] <= (ACC_W'(b2_s4[part]) <<< FRAC_W) - ACC_W'(q[part]);
    end
  end

  // X1, X7 = h0 -+ j k0 and X3, X5 = h1 +- j k1
  always_ff @(posedge clk) begin
    for (int n = 0; n < 4; n++) begin
      out_re[2*n] <= OUT_W'(even_s5[RE][n]) <<< FRAC_W;
      out_im[2*n] <= OUT_W'(even_s5[IM][n]) <<< FRAC_W;
    end
    out_re[1] <= OUT_W'(h0[RE]) + OUT_W'(k0[IM]);
    out_im[1] <= OUT_W'(h0[IM]) - OUT_W'(k0[RE]);
    out_re[7] <= OUT_W'(h0[RE]) - OUT_W'(k0[IM]);
    out_im[7] <= OUT_W'(h0[IM]) + OUT_W'(k0[RE]);
    out_re[3] <= OUT_W'(h1[RE]) - OUT_W'(k1[IM]);
    out_im[3] <= OUT_W'(h1[IM]) + OUT_W'(k1[RE]);
    out_re[5] <= OUT_W'(h1[RE]) + OUT_W'(k1[IM]);
    out_im[5] <= OUT_W'(h1[IM]) - OUT_W'(k1[RE]);
  end

endmodule
