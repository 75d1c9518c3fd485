// =============================================================================
// aq_xf_p8.sv  Eight-point Winograd DFT kernel
// =============================================================================

module aq_xf_p8 #(
    parameter int TAG_W = 1
) (
    input  logic                                                  clk,
    input  logic                                                  rst_n,
    input  logic                                                  in_valid,
    input  logic        [          TAG_W-1:0]                     in_tag,
    input  logic signed [aq_pkg::SHIFT_W-1:0]                     in_shift,
    input  logic        [                7:0][aq_pkg::DATA_W-1:0] in_re,
    input  logic        [                7:0][aq_pkg::DATA_W-1:0] in_im,
    output logic                                                  out_valid,
    output logic        [          TAG_W-1:0]                     out_tag,
    output logic                                                  out_sat,
    output logic        [                7:0][aq_pkg::DATA_W-1:0] out_re,
    output logic        [                7:0][aq_pkg::DATA_W-1:0] out_im
);

  import aq_pkg::DATA_W;
  import aq_pkg::SHIFT_W;

  localparam int FRAC_W = 5;
  localparam int WINO_W = DATA_W + 4 + FRAC_W;
  localparam int WINO_LATENCY = 6;
  localparam int ROUND_LATENCY = 2;
  localparam int LATENCY = 1 + WINO_LATENCY + ROUND_LATENCY;

  logic signed [SHIFT_W-1:0] round_shift;

  logic [7:0][DATA_W-1:0] x_re;
  logic [7:0][DATA_W-1:0] x_im;
  logic [7:0][WINO_W-1:0] wino_re;
  logic [7:0][WINO_W-1:0] wino_im;
  logic [7:0] clip_re;
  logic [7:0] clip_im;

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
  // Datapath
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    x_re <= in_re;
    x_im <= in_im;
  end

  aq_xf_wino8 #(
      .IN_W  (DATA_W),
      .FRAC_W(FRAC_W),
      .OUT_W (WINO_W)
  ) u_wino8 (
      .clk   (clk),
      .in_re (x_re),
      .in_im (x_im),
      .out_re(wino_re),
      .out_im(wino_im)
  );

  for (genvar k = 0; k < 8; k++) begin : g_round
    aq_xf_round #(
        .IN_W  (WINO_W),
        .FRAC_W(FRAC_W)
    ) u_round_re (
        .clk      (clk),
        .in_value (wino_re[k]),
        .in_shift (round_shift),
        .out_value(out_re[k]),
        .out_clip (clip_re[k])
    );

    aq_xf_round #(
        .IN_W  (WINO_W),
        .FRAC_W(FRAC_W)
    ) u_round_im (
        .clk      (clk),
        .in_value (wino_im[k]),
        .in_shift (round_shift),
        .out_value(out_im[k]),
        .out_clip (clip_im[k])
    );
  end

  assign out_sat = |{clip_re, clip_im};

endmodule
