// =============================================================================
// aq_xf_r5.sv  Radix-5 butterfly with output twiddles
// =============================================================================

module aq_xf_r5 #(
    parameter int TAG_W      = 1,
    parameter int N2         = 625,
    parameter int TW_INDEX_W = $clog2(N2)
) (
    input  logic                                                  clk,
    input  logic                                                  rst_n,
    input  logic                                                  in_valid,
    input  logic        [          TAG_W-1:0]                     in_tag,
    input  logic signed [aq_pkg::SHIFT_W-1:0]                     in_shift,
    input  logic        [                4:0][aq_pkg::DATA_W-1:0] in_re,
    input  logic        [                4:0][aq_pkg::DATA_W-1:0] in_im,
    input  logic        [                3:0][    TW_INDEX_W-1:0] in_twiddle,
    output logic                                                  out_valid,
    output logic        [          TAG_W-1:0]                     out_tag,
    output logic                                                  out_sat,
    output logic        [                4:0][aq_pkg::DATA_W-1:0] out_re,
    output logic        [                4:0][aq_pkg::DATA_W-1:0] out_im
);

  import aq_pkg::COEF_W;
  import aq_pkg::DATA_W;
  import aq_pkg::SHIFT_W;

  localparam int FRAC_W = 5;
  localparam int WINO_W = DATA_W + 3 + FRAC_W;
  localparam int WINO_LATENCY = 6;

  // Twiddle products keep two guard bits more than the Winograd sums
  localparam int TW_DROP_W = COEF_W - 1 - 2;
  localparam int OUT_FRAC_W = FRAC_W + 2;
  localparam int TW_OUT_W = WINO_W + COEF_W + 1 - TW_DROP_W;
  localparam int CMUL_LATENCY = 2;
  localparam int ROUND_LATENCY = 2;

  // A conjugated twiddle holds the negated imaginary part of its table entry.
  // The 625-point table holds -2^17 (-1.0) at entry 156, whose negation has no
  // 18-bit code, so the twiddle registers are one bit wider than the table.
  localparam int TW_W = COEF_W + 1;

  localparam int LATENCY = 1 + WINO_LATENCY + CMUL_LATENCY + ROUND_LATENCY;
  localparam int HALF = (N2 - 1) / 2;
  localparam int ROM_INDEX_W = $clog2(N2);

  localparam logic [TW_INDEX_W-1:0] TW_HALF = TW_INDEX_W'(HALF);
  localparam logic [TW_INDEX_W-1:0] TW_N2 = TW_INDEX_W'(N2);

  if (N2 != 25 && N2 != 125 && N2 != 625) begin : g_bad_n2
    $error("aq_xf_r5: N2 must be 25, 125 or 625");
  end
  if (TW_INDEX_W != $clog2(N2)) begin : g_bad_index_w
    $error("aq_xf_r5: TW_INDEX_W must be $clog2(N2)");
  end

  logic signed [SHIFT_W-1:0] round_shift;

  logic [4:0][DATA_W-1:0] x_re;
  logic [4:0][DATA_W-1:0] x_im;
  logic [3:0][TW_INDEX_W-1:0] twiddle_index;

  logic [4:0][WINO_W-1:0] wino_re;
  logic [4:0][WINO_W-1:0] wino_im;

  logic [3:0][TW_INDEX_W-1:0] folded_index;
  logic [3:0] folded_conjugate;
  logic [3:0] folded_unity;
  logic [3:0][TW_INDEX_W-1:0] rom_index;
  logic [3:0] rom_conjugate;
  logic [3:0] rom_unity;
  logic signed [COEF_W-1:0] rom_re[4];
  logic signed [COEF_W-1:0] rom_im[4];
  logic signed [TW_W-1:0] twiddle_re[4];
  logic signed [TW_W-1:0] twiddle_im[4];
  logic [3:0] twiddle_unity;

  logic signed [TW_OUT_W-1:0] product_re[5];
  logic signed [TW_OUT_W-1:0] product_im[5];
  logic signed [WINO_W-1:0] dc_re;
  logic signed [WINO_W-1:0] dc_im;
  logic [4:0] clip_re;
  logic [4:0] clip_im;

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
  // Input registers
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    x_re          <= in_re;
    x_im          <= in_im;
    twiddle_index <= in_twiddle;
  end

  // ---------------------------------------------------------------------------
  // Winograd core
  // ---------------------------------------------------------------------------
  aq_xf_wino5 #(
      .IN_W  (DATA_W),
      .FRAC_W(FRAC_W),
      .OUT_W (WINO_W)
  ) u_wino5 (
      .clk   (clk),
      .in_re (x_re),
      .in_im (x_im),
      .out_re(wino_re),
      .out_im(wino_im)
  );

  // ---------------------------------------------------------------------------
  // Twiddle lookup
  // ---------------------------------------------------------------------------
  // The table holds e <= (N2-1)/2. A larger e reads entry N2 - e and
  // conjugates it, and e = 0 bypasses the multiplier.
  always_ff @(posedge clk) begin
    for (int q = 0; q < 4; q++) begin
      folded_conjugate[q] <= twiddle_index[q] > TW_HALF;
      folded_unity[q]     <= twiddle_index[q] == '0;
      if (twiddle_index[q] > TW_HALF) begin
        folded_index[q] <= TW_N2 - twiddle_index[q];
      end else begin
        folded_index[q] <= twiddle_index[q];
      end
    end
  end

  aq_xf_delay #(
      .WIDTH(4 * (TW_INDEX_W + 2)),
      .DEPTH(WINO_LATENCY - 2)
  ) u_index_delay (
      .clk     (clk),
      .in_data ({folded_index, folded_conjugate, folded_unity}),
      .out_data({rom_index, rom_conjugate, rom_unity})
  );

  for (genvar q = 0; q < 4; q++) begin : g_twiddle
    aq_xf_twiddle_rom #(
        .N      (N2),
        .INDEX_W(ROM_INDEX_W)
    ) u_rom (
        .index (rom_index[q]),
        .out_re(rom_re[q]),
        .out_im(rom_im[q])
    );
  end

  always_ff @(posedge clk) begin
    for (int q = 0; q < 4; q++) begin
      twiddle_re[q] <= TW_W'(rom_re[q]);
      twiddle_im[q] <= rom_conjugate[q] ? -TW_W'(rom_im[q]) : TW_W'(rom_im[q]);
    end
    twiddle_unity <= rom_unity;
  end

  // ---------------------------------------------------------------------------
  // Twiddle multiply
  // ---------------------------------------------------------------------------
  for (genvar q = 1; q < 5; q++) begin : g_cmul
    aq_xf_cmul #(
        .DATA_W(WINO_W),
        .TW_W  (TW_W),
        .DROP_W(TW_DROP_W),
        .OUT_W (TW_OUT_W)
    ) u_cmul (
        .clk          (clk),
        .in_re        (wino_re[q]),
        .in_im        (wino_im[q]),
        .in_twiddle_re(twiddle_re[q-1]),
        .in_twiddle_im(twiddle_im[q-1]),
        .in_unity     (twiddle_unity[q-1]),
        .out_re       (product_re[q]),
        .out_im       (product_im[q])
    );
  end

  aq_xf_delay #(
      .WIDTH(2 * WINO_W),
      .DEPTH(CMUL_LATENCY)
  ) u_dc_delay (
      .clk     (clk),
      .in_data ({wino_re[0], wino_im[0]}),
      .out_data({dc_re, dc_im})
  );

  assign product_re[0] = TW_OUT_W'(dc_re) <<< (OUT_FRAC_W - FRAC_W);
  assign product_im[0] = TW_OUT_W'(dc_im) <<< (OUT_FRAC_W - FRAC_W);

  // ---------------------------------------------------------------------------
  // Output rounding
  // ---------------------------------------------------------------------------
  for (genvar k = 0; k < 5; k++) begin : g_round
    aq_xf_round #(
        .IN_W  (TW_OUT_W),
        .FRAC_W(OUT_FRAC_W)
    ) u_round_re (
        .clk      (clk),
        .in_value (product_re[k]),
        .in_shift (round_shift),
        .out_value(out_re[k]),
        .out_clip (clip_re[k])
    );

    aq_xf_round #(
        .IN_W  (TW_OUT_W),
        .FRAC_W(OUT_FRAC_W)
    ) u_round_im (
        .clk      (clk),
        .in_value (product_im[k]),
        .in_shift (round_shift),
        .out_value(out_im[k]),
        .out_clip (clip_im[k])
    );
  end

  assign out_sat = |{clip_re, clip_im};

endmodule
