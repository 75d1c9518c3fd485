// =============================================================================
// aq_xf_p16.sv  Split-radix 16-point Winograd DFT kernel
// =============================================================================

module aq_xf_p16 #(
    parameter int TAG_W = 1
) (
    input  logic                                                  clk,
    input  logic                                                  rst_n,
    input  logic                                                  in_valid,
    input  logic        [          TAG_W-1:0]                     in_tag,
    input  logic signed [aq_pkg::SHIFT_W-1:0]                     in_shift,
    input  logic        [               15:0][aq_pkg::DATA_W-1:0] in_re,
    input  logic        [               15:0][aq_pkg::DATA_W-1:0] in_im,
    output logic                                                  out_valid,
    output logic        [          TAG_W-1:0]                     out_tag,
    output logic                                                  out_sat,
    output logic        [               15:0][aq_pkg::DATA_W-1:0] out_re,
    output logic        [               15:0][aq_pkg::DATA_W-1:0] out_im
);

  import aq_pkg::COEF_W;
  import aq_pkg::DATA_W;
  import aq_pkg::SHIFT_W;

  localparam int RE = 0;
  localparam int IM = 1;

  // Split radix as in "Optimized FFT Algorithm and its Application to Fast GPS
  // Signal Acquisition", section 4.3, with Winograd's 8-point DFT inside.
  // X[2k] is the 8-point DFT of a[n] = x[n] + x[n+8]. X[4k+1] and X[4k+3] are
  // 4-point DFTs of z[n] W16^n and z'[n] W16^3n, with d[n] = x[n] - x[n+8],
  // z[n] = d[n] - j d[n+4] and z'[n] = d[n] + j d[n+4]. A rotation by W16 or
  // W16^3 takes three products with k = S (re + im):
  //   z W16   = (k + (C-S) re) + j ((C+S) im - k)
  //   z W16^3 = (k + (C-S) im) + j (k - (C+S) re)
  // where C = cos(pi/8) and S = sin(pi/8). W16^2 = (1 - j) c with
  // c = cos(pi/4). W16^6 = -(1 + j) c and W16^9 = -W16 are applied without the
  // sign, which the 4-point sums take instead.
  localparam logic signed [COEF_W-1:0] COEF_W8 = 18'sd92682;  // 2^-17
  localparam logic signed [COEF_W-1:0] COEF_SIN = 18'sd100318;  // 2^-18
  localparam logic signed [COEF_W-1:0] COEF_COS_MINUS_SIN = 18'sd70936;  // 2^-17
  localparam logic signed [COEF_W-1:0] COEF_COS_PLUS_SIN = 18'sd85627;  // 2^-16
  localparam int COEF_W8_FRAC = 17;
  localparam int COEF_SIN_FRAC = 18;
  localparam int COEF_COS_MINUS_SIN_FRAC = 17;
  localparam int COEF_COS_PLUS_SIN_FRAC = 16;

  localparam int FRAC_W = 5;
  localparam int W1 = DATA_W + 1;
  localparam int W2 = DATA_W + 2;
  localparam int W3 = DATA_W + 3;
  localparam int ROT_W = W3 + FRAC_W;
  localparam int SUM_W = DATA_W + 4 + FRAC_W;
  localparam int OUT_W = DATA_W + 5 + FRAC_W;
  localparam int W8_W = W3 + COEF_W - (COEF_W8_FRAC - FRAC_W);
  localparam int SIN_W = W3 + COEF_W - (COEF_SIN_FRAC - FRAC_W);
  localparam int MINUS_W = W2 + COEF_W - (COEF_COS_MINUS_SIN_FRAC - FRAC_W);
  localparam int PLUS_W = W2 + COEF_W - (COEF_COS_PLUS_SIN_FRAC - FRAC_W);

  localparam int WINO_LATENCY = 6;
  localparam int ROUND_LATENCY = 2;
  localparam int LATENCY = 2 + WINO_LATENCY + 1 + ROUND_LATENCY;

  // Rotation slots: z1 by W16, z3 by W16^3, z'1 by W16^3, z'3 by W16
  localparam int ROTATIONS = 4;
  localparam logic [ROTATIONS-1:0] ROT_BY_W16 = 4'b1001;

  logic signed [SHIFT_W-1:0] round_shift;

  logic signed [DATA_W-1:0] x[2][16];
  logic [15:0][DATA_W-1:0] x_re;
  logic [15:0][DATA_W-1:0] x_im;

  logic [7:0][W1-1:0] a_re;
  logic [7:0][W1-1:0] a_im;
  logic signed [W1-1:0] d[2][8];
  logic [7:0][OUT_W-1:0] even_re;
  logic [7:0][OUT_W-1:0] even_im;

  logic signed [W2-1:0] z[2][4];
  logic signed [W2-1:0] zp[2][4];

  logic signed [W2-1:0] rot_in[2][ROTATIONS];
  logic signed [W3-1:0] rot_sum[ROTATIONS];
  logic signed [W3-1:0] w8_in[2][2];
  logic signed [W2-1:0] z0_s3[2];
  logic signed [W2-1:0] zp0_s3[2];

  logic signed [SIN_W-1:0] rot_k[ROTATIONS];
  logic signed [MINUS_W-1:0] rot_minus[ROTATIONS];
  logic signed [PLUS_W-1:0] rot_plus[ROTATIONS];
  logic signed [W8_W-1:0] w8_product[2][2];
  logic signed [W2-1:0] z0_s4[2];
  logic signed [W2-1:0] zp0_s4[2];
  logic signed [W2-1:0] z0_s5[2];
  logic signed [W2-1:0] zp0_s5[2];

  logic signed [ROT_W-1:0] y0[2];
  logic signed [ROT_W-1:0] y1[2];
  logic signed [ROT_W-1:0] y2[2];
  logic signed [ROT_W-1:0] y3[2];
  logic signed [ROT_W-1:0] yp0[2];
  logic signed [ROT_W-1:0] yp1[2];
  logic signed [ROT_W-1:0] yp2_neg[2];
  logic signed [ROT_W-1:0] yp3_neg[2];

  logic signed [SUM_W-1:0] sum_p[2];
  logic signed [SUM_W-1:0] sum_q[2];
  logic signed [SUM_W-1:0] sum_r[2];
  logic signed [SUM_W-1:0] sum_t[2];
  logic signed [SUM_W-1:0] sum_pp[2];
  logic signed [SUM_W-1:0] sum_qp[2];
  logic signed [SUM_W-1:0] sum_rp[2];
  logic signed [SUM_W-1:0] sum_tp[2];

  logic [15:0][OUT_W-1:0] result_re;
  logic [15:0][OUT_W-1:0] result_im;
  logic [15:0] clip_re;
  logic [15:0] clip_im;

  // ---------------------------------------------------------------------------
  // Valid, tag and shift
  // ---------------------------------------------------------------------------
  aq_xf_kernel_pipe #(
      .TAG_W        (TAG_W),
      .LATENCY      (LATENCY),
      .SHIFT_LATENCY(LATENCY - ROUND_LATENCY)
  ) u_pipe (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_tag   (in_tag),
      .in_shift (in_shift),
      .out_valid(out_valid),
      .out_tag  (out_tag),
      .out_shift(round_shift)
  );

  // ---------------------------------------------------------------------------
  // Input registers and radix-2 split
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    x_re <= in_re;
    x_im <= in_im;
  end

  always_comb begin
    for (int n = 0; n < 16; n++) begin
      x[RE][n] = x_re[n];
      x[IM][n] = x_im[n];
    end
  end

  always_ff @(posedge clk) begin
    for (int n = 0; n < 8; n++) begin
      a_re[n] <= W1'(x[RE][n]) + W1'(x[RE][n+8]);
      a_im[n] <= W1'(x[IM][n]) + W1'(x[IM][n+8]);
      for (int part = 0; part < 2; part++) begin
        d[part][n] <= W1'(x[part][n]) - W1'(x[part][n+8]);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Even outputs
  // ---------------------------------------------------------------------------
  aq_xf_wino8 #(
      .IN_W  (W1),
      .FRAC_W(FRAC_W),
      .OUT_W (OUT_W)
  ) u_wino8 (
      .clk   (clk),
      .in_re (a_re),
      .in_im (a_im),
      .out_re(even_re),
      .out_im(even_im)
  );

  // ---------------------------------------------------------------------------
  // Odd inputs z and z'
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    for (int n = 0; n < 4; n++) begin
      z[RE][n]  <= W2'(d[RE][n]) + W2'(d[IM][n+4]);
      z[IM][n]  <= W2'(d[IM][n]) - W2'(d[RE][n+4]);
      zp[RE][n] <= W2'(d[RE][n]) - W2'(d[IM][n+4]);
      zp[IM][n] <= W2'(d[IM][n]) + W2'(d[RE][n+4]);
    end
  end

  // ---------------------------------------------------------------------------
  // Rotation operands
  // ---------------------------------------------------------------------------
  // w8_in[0] = z2 (1 - j) and w8_in[1] = z'2 (1 + j), both to be scaled by c
  always_ff @(posedge clk) begin
    for (int part = 0; part < 2; part++) begin
      rot_in[part][0] <= z[part][1];
      rot_in[part][1] <= z[part][3];
      rot_in[part][2] <= zp[part][1];
      rot_in[part][3] <= zp[part][3];
      z0_s3[part]     <= z[part][0];
      zp0_s3[part]    <= zp[part][0];
    end
    rot_sum[0]   <= W3'(z[RE][1]) + W3'(z[IM][1]);
    rot_sum[1]   <= W3'(z[RE][3]) + W3'(z[IM][3]);
    rot_sum[2]   <= W3'(zp[RE][1]) + W3'(zp[IM][1]);
    rot_sum[3]   <= W3'(zp[RE][3]) + W3'(zp[IM][3]);
    w8_in[RE][0] <= W3'(z[RE][2]) + W3'(z[IM][2]);
    w8_in[IM][0] <= W3'(z[IM][2]) - W3'(z[RE][2]);
    w8_in[RE][1] <= W3'(zp[RE][2]) - W3'(zp[IM][2]);
    w8_in[IM][1] <= W3'(zp[RE][2]) + W3'(zp[IM][2]);
  end

  // ---------------------------------------------------------------------------
  // Rotation products
  // ---------------------------------------------------------------------------
  for (genvar r = 0; r < ROTATIONS; r++) begin : g_rotation
    localparam int MINUS_PART = ROT_BY_W16[r] ? RE : IM;
    localparam int PLUS_PART = ROT_BY_W16[r] ? IM : RE;

    aq_mul #(
        .A_W   (W3),
        .B_W   (COEF_W),
        .DROP_W(COEF_SIN_FRAC - FRAC_W),
        .OUT_W (SIN_W)
    ) u_mul_sin (
        .clk            (clk),
        .in_a           (rot_sum[r]),
        .in_b           (COEF_SIN),
        .in_bypass      (1'b0),
        .in_bypass_value('0),
        .out_product    (rot_k[r])
    );

    aq_mul #(
        .A_W   (W2),
        .B_W   (COEF_W),
        .DROP_W(COEF_COS_MINUS_SIN_FRAC - FRAC_W),
        .OUT_W (MINUS_W)
    ) u_mul_minus (
        .clk            (clk),
        .in_a           (rot_in[MINUS_PART][r]),
        .in_b           (COEF_COS_MINUS_SIN),
        .in_bypass      (1'b0),
        .in_bypass_value('0),
        .out_product    (rot_minus[r])
    );

    aq_mul #(
        .A_W   (W2),
        .B_W   (COEF_W),
        .DROP_W(COEF_COS_PLUS_SIN_FRAC - FRAC_W),
        .OUT_W (PLUS_W)
    ) u_mul_plus (
        .clk            (clk),
        .in_a           (rot_in[PLUS_PART][r]),
        .in_b           (COEF_COS_PLUS_SIN),
        .in_bypass      (1'b0),
        .in_bypass_value('0),
        .out_product    (rot_plus[r])
    );
  end

  for (genvar b = 0; b < 2; b++) begin : g_w8
    for (genvar part = 0; part < 2; part++) begin : g_part
      aq_mul #(
          .A_W   (W3),
          .B_W   (COEF_W),
          .DROP_W(COEF_W8_FRAC - FRAC_W),
          .OUT_W (W8_W)
      ) u_mul_w8 (
          .clk            (clk),
          .in_a           (w8_in[part][b]),
          .in_b           (COEF_W8),
          .in_bypass      (1'b0),
          .in_bypass_value('0),
          .out_product    (w8_product[part][b])
      );
    end
  end

  always_ff @(posedge clk) begin
    z0_s4  <= z0_s3;
    zp0_s4 <= zp0_s3;
    z0_s5  <= z0_s4;
    zp0_s5 <= zp0_s4;
  end

  // ---------------------------------------------------------------------------
  // Rotated points
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    for (int part = 0; part < 2; part++) begin
      y0[part]      <= ROT_W'(z0_s5[part]) <<< FRAC_W;
      yp0[part]     <= ROT_W'(zp0_s5[part]) <<< FRAC_W;
      y2[part]      <= ROT_W'(w8_product[part][0]);
      yp2_neg[part] <= ROT_W'(w8_product[part][1]);
    end
    y1[RE]      <= ROT_W'(rot_k[0]) + ROT_W'(rot_minus[0]);
    y1[IM]      <= ROT_W'(rot_plus[0]) - ROT_W'(rot_k[0]);
    y3[RE]      <= ROT_W'(rot_k[1]) + ROT_W'(rot_minus[1]);
    y3[IM]      <= ROT_W'(rot_k[1]) - ROT_W'(rot_plus[1]);
    yp1[RE]     <= ROT_W'(rot_k[2]) + ROT_W'(rot_minus[2]);
    yp1[IM]     <= ROT_W'(rot_k[2]) - ROT_W'(rot_plus[2]);
    yp3_neg[RE] <= ROT_W'(rot_k[3]) + ROT_W'(rot_minus[3]);
    yp3_neg[IM] <= ROT_W'(rot_plus[3]) - ROT_W'(rot_k[3]);
  end

  // ---------------------------------------------------------------------------
  // Odd 4-point DFTs
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    for (int part = 0; part < 2; part++) begin
      sum_p[part]  <= SUM_W'(y0[part]) + SUM_W'(y2[part]);
      sum_q[part]  <= SUM_W'(y0[part]) - SUM_W'(y2[part]);
      sum_r[part]  <= SUM_W'(y1[part]) + SUM_W'(y3[part]);
      sum_t[part]  <= SUM_W'(y1[part]) - SUM_W'(y3[part]);
      sum_pp[part] <= SUM_W'(yp0[part]) - SUM_W'(yp2_neg[part]);
      sum_qp[part] <= SUM_W'(yp0[part]) + SUM_W'(yp2_neg[part]);
      sum_rp[part] <= SUM_W'(yp1[part]) - SUM_W'(yp3_neg[part]);
      sum_tp[part] <= SUM_W'(yp1[part]) + SUM_W'(yp3_neg[part]);
    end
  end

  // X[4k+1] = (P + R, Q - jT, P - R, Q + jT), likewise X[4k+3]
  always_ff @(posedge clk) begin
    for (int k = 0; k < 8; k++) begin
      result_re[2*k] <= even_re[k];
      result_im[2*k] <= even_im[k];
    end
    result_re[1]  <= OUT_W'(sum_p[RE]) + OUT_W'(sum_r[RE]);
    result_im[1]  <= OUT_W'(sum_p[IM]) + OUT_W'(sum_r[IM]);
    result_re[5]  <= OUT_W'(sum_q[RE]) + OUT_W'(sum_t[IM]);
    result_im[5]  <= OUT_W'(sum_q[IM]) - OUT_W'(sum_t[RE]);
    result_re[9]  <= OUT_W'(sum_p[RE]) - OUT_W'(sum_r[RE]);
    result_im[9]  <= OUT_W'(sum_p[IM]) - OUT_W'(sum_r[IM]);
    result_re[13] <= OUT_W'(sum_q[RE]) - OUT_W'(sum_t[IM]);
    result_im[13] <= OUT_W'(sum_q[IM]) + OUT_W'(sum_t[RE]);
    result_re[3]  <= OUT_W'(sum_pp[RE]) + OUT_W'(sum_rp[RE]);
    result_im[3]  <= OUT_W'(sum_pp[IM]) + OUT_W'(sum_rp[IM]);
    result_re[7]  <= OUT_W'(sum_qp[RE]) + OUT_W'(sum_tp[IM]);
    result_im[7]  <= OUT_W'(sum_qp[IM]) - OUT_W'(sum_tp[RE]);
    result_re[11] <= OUT_W'(sum_pp[RE]) - OUT_W'(sum_rp[RE]);
    result_im[11] <= OUT_W'(sum_pp[IM]) - OUT_W'(sum_rp[IM]);
    result_re[15] <= OUT_W'(sum_qp[RE]) - OUT_W'(sum_tp[IM]);
    result_im[15] <= OUT_W'(sum_qp[IM]) + OUT_W'(sum_tp[RE]);
  end

  // ---------------------------------------------------------------------------
  // Output rounding
  // ---------------------------------------------------------------------------
  for (genvar k = 0; k < 16; k++) begin : g_round
    aq_xf_round #(
        .IN_W  (OUT_W),
        .FRAC_W(FRAC_W)
    ) u_round_re (
        .clk      (clk),
        .in_value (result_re[k]),
        .in_shift (round_shift),
        .out_value(out_re[k]),
        .out_clip (clip_re[k])
    );

    aq_xf_round #(
        .IN_W  (OUT_W),
        .FRAC_W(FRAC_W)
    ) u_round_im (
        .clk      (clk),
        .in_value (result_im[k]),
        .in_shift (round_shift),
        .out_value(out_im[k]),
        .out_clip (clip_im[k])
    );
  end

  assign out_sat = |{clip_re, clip_im};

endmodule
