// =============================================================================
// aq_xf_p2.sv  Two twiddled radix-2 butterflies
// =============================================================================

module aq_xf_p2 #(
    parameter int TAG_W = 1
) (
    input  logic                                                  clk,
    input  logic                                                  rst_n,
    input  logic                                                  in_valid,
    input  logic        [          TAG_W-1:0]                     in_tag,
    input  logic signed [aq_pkg::SHIFT_W-1:0]                     in_shift,
    input  logic        [                3:0][aq_pkg::DATA_W-1:0] in_re,
    input  logic        [                3:0][aq_pkg::DATA_W-1:0] in_im,
    input  logic        [                1:0][               4:0] in_twiddle,
    output logic                                                  out_valid,
    output logic        [          TAG_W-1:0]                     out_tag,
    output logic                                                  out_sat,
    output logic        [                3:0][aq_pkg::DATA_W-1:0] out_re,
    output logic        [                3:0][aq_pkg::DATA_W-1:0] out_im
);

  import aq_pkg::COEF_W;
  import aq_pkg::DATA_W;
  import aq_pkg::SHIFT_W;

  localparam int TW_INDEX_W = 5;
  localparam int FRAC_W = 7;
  localparam int TW_DROP_W = COEF_W - 1 - FRAC_W;
  localparam int PRODUCT_W = DATA_W + COEF_W + 1 - TW_DROP_W;
  localparam int SUM_W = PRODUCT_W + 1;
  localparam int CMUL_LATENCY = 2;
  localparam int ROUND_LATENCY = 2;
  localparam int LATENCY = 2 + CMUL_LATENCY + 1 + ROUND_LATENCY;

  logic signed [SHIFT_W-1:0] round_shift;

  logic signed [DATA_W-1:0] x_re[4];
  logic signed [DATA_W-1:0] x_im[4];
  logic [1:0][TW_INDEX_W-1:0] twiddle_index;

  logic signed [DATA_W-1:0] top_re[2];
  logic signed [DATA_W-1:0] top_im[2];
  logic signed [DATA_W-1:0] bottom_re[2];
  logic signed [DATA_W-1:0] bottom_im[2];
  logic signed [COEF_W-1:0] rom_re[2];
  logic signed [COEF_W-1:0] rom_im[2];
  logic signed [COEF_W-1:0] twiddle_re[2];
  logic signed [COEF_W-1:0] twiddle_im[2];
  logic [1:0] twiddle_unity;

  logic signed [PRODUCT_W-1:0] product_re[2];
  logic signed [PRODUCT_W-1:0] product_im[2];
  logic signed [DATA_W-1:0] top_delayed_re[2];
  logic signed [DATA_W-1:0] top_delayed_im[2];
  logic [3:0][SUM_W-1:0] result_re;
  logic [3:0][SUM_W-1:0] result_im;
  logic [3:0] clip_re;
  logic [3:0] clip_im;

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
  // Input registers and twiddle lookup
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    for (int n = 0; n < 4; n++) begin
      x_re[n] <= in_re[n];
      x_im[n] <= in_im[n];
    end
    twiddle_index <= in_twiddle;
  end

  for (genvar b = 0; b < 2; b++) begin : g_rom
    aq_xf_twiddle_rom #(
        .N      (32),
        .INDEX_W(TW_INDEX_W)
    ) u_rom (
        .index (twiddle_index[b]),
        .out_re(rom_re[b]),
        .out_im(rom_im[b])
    );
  end

  always_ff @(posedge clk) begin
    for (int b = 0; b < 2; b++) begin
      top_re[b]        <= x_re[2*b];
      top_im[b]        <= x_im[2*b];
      bottom_re[b]     <= x_re[2*b+1];
      bottom_im[b]     <= x_im[2*b+1];
      twiddle_re[b]    <= rom_re[b];
      twiddle_im[b]    <= rom_im[b];
      twiddle_unity[b] <= twiddle_index[b] == '0;
    end
  end

  // ---------------------------------------------------------------------------
  // Butterflies
  // ---------------------------------------------------------------------------
  for (genvar b = 0; b < 2; b++) begin : g_butterfly
    aq_xf_cmul #(
        .DATA_W(DATA_W),
        .DROP_W(TW_DROP_W),
        .OUT_W (PRODUCT_W)
    ) u_cmul (
        .clk          (clk),
        .in_re        (bottom_re[b]),
        .in_im        (bottom_im[b]),
        .in_twiddle_re(twiddle_re[b]),
        .in_twiddle_im(twiddle_im[b]),
        .in_unity     (twiddle_unity[b]),
        .out_re       (product_re[b]),
        .out_im       (product_im[b])
    );

    aq_xf_delay #(
        .WIDTH(2 * DATA_W),
        .DEPTH(CMUL_LATENCY)
    ) u_top_delay (
        .clk     (clk),
        .in_data ({top_re[b], top_im[b]}),
        .out_data({top_delayed_re[b], top_delayed_im[b]})
    );
  end

  always_ff @(posedge clk) begin
    for (int b = 0; b < 2; b++) begin
      result_re[2*b]   <= (SUM_W'(top_delayed_re[b]) <<< FRAC_W) + SUM_W'(product_re[b]);
      result_im[2*b]   <= (SUM_W'(top_delayed_im[b]) <<< FRAC_W) + SUM_W'(product_im[b]);
      result_re[2*b+1] <= (SUM_W'(top_delayed_re[b]) <<< FRAC_W) - SUM_W'(product_re[b]);
      result_im[2*b+1] <= (SUM_W'(top_delayed_im[b]) <<< FRAC_W) - SUM_W'(product_im[b]);
    end
  end

  // ---------------------------------------------------------------------------
  // Output rounding
  // ---------------------------------------------------------------------------
  for (genvar k = 0; k < 4; k++) begin : g_round
    aq_xf_round #(
        .IN_W  (SUM_W),
        .FRAC_W(FRAC_W)
    ) u_round_re (
        .clk      (clk),
        .in_value (result_re[k]),
        .in_shift (round_shift),
        .out_value(out_re[k]),
        .out_clip (clip_re[k])
    );

    aq_xf_round #(
        .IN_W  (SUM_W),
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
