// =============================================================================
// aq_xf_compute.sv  Kernel feed, kernels and write steps
// =============================================================================

module aq_xf_compute
  import aq_pkg::DATA_W;
  import aq_pkg::SHIFT_W;
  import aq_pkg::pow5;
  import aq_xf_pass_pkg::*;
#(
    parameter  int N1        = 8,
    parameter  int R5_DIGITS = 4,
    localparam int N2        = pow5(R5_DIGITS),
    localparam int TW_W      = $clog2(N2)
) (
    input logic                      clk,
    input logic                      rst_n,
    input pass_kind_e                pass_kind,
    input logic signed [SHIFT_W-1:0] pass_shift,

    // Kernel feed
    input logic                          in_valid,
    input logic                          in_final,
    input logic                          in_unit_end,
    input logic [SLOTS-1:0][ DATA_W-1:0] in_re,
    input logic [SLOTS-1:0][ DATA_W-1:0] in_im,
    input logic [      3:0][   TW_W-1:0] in_twiddle,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the wideband radix-2 kernel takes these
    input logic [      1:0][P2_TW_W-1:0] in_p2_twiddle,
    /* verilator lint_on UNUSEDSIGNAL */

    // Write steps
    output logic                         wr_step,
    output logic                         wr_final,
    output logic [SLOTS-1:0][DATA_W-1:0] wr_re,
    output logic [SLOTS-1:0][DATA_W-1:0] wr_im,
    output logic                         sat
);

  localparam int TAG_W = 1;
  localparam int QUAD = 4;

  typedef logic [QUAD-1:0][DATA_W-1:0] quad_t;

  logic r5_pass;

  assign r5_pass = pass_kind == PASS_R5_FIRST || pass_kind == PASS_R5_MID ||
                   pass_kind == PASS_R5_LAST;

  // ---------------------------------------------------------------------------
  // Radix-5 kernel
  // ---------------------------------------------------------------------------
  logic                         r5_out_valid;
  logic [TAG_W-1:0]             r5_out_tag;
  logic [SLOTS-1:0][DATA_W-1:0] r5_out_re;
  logic [SLOTS-1:0][DATA_W-1:0] r5_out_im;
  logic                         r5_out_sat;

  aq_xf_r5 #(
      .N2   (N2),
      .TAG_W(TAG_W)
  ) u_r5 (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (in_valid && r5_pass),
      .in_tag    (in_final),
      .in_re     (in_re),
      .in_im     (in_im),
      .in_twiddle(in_twiddle),
      .in_shift  (pass_shift),
      .out_valid (r5_out_valid),
      .out_tag   (r5_out_tag),
      .out_re    (r5_out_re),
      .out_im    (r5_out_im),
      .out_sat   (r5_out_sat)
  );

  // ---------------------------------------------------------------------------
  // Power-of-two kernels
  // ---------------------------------------------------------------------------
  logic  pow2_step;
  logic  pow2_final;
  quad_t pow2_re;
  quad_t pow2_im;
  logic  pow2_sat;

  if (N1 == 8) begin : gen_narrow

    // Two steps of four points feed one 8-point module
    quad_t                         hold_re;
    quad_t                         hold_im;
    logic  [TAG_W-1:0]             out_tag;
    logic  [      7:0][DATA_W-1:0] out_re;
    logic  [      7:0][DATA_W-1:0] out_im;
    logic                          out_valid;
    logic                          out_sat;
    quad_t                         rest_re;
    quad_t                         rest_im;
    logic                          rest_pending;
    logic                          rest_final;

    always_ff @(posedge clk) begin
      if (in_valid && !in_unit_end) begin
        hold_re <= in_re[QUAD-1:0];
        hold_im <= in_im[QUAD-1:0];
      end
    end

    aq_xf_p8 #(
        .TAG_W(TAG_W)
    ) u_p8 (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (in_valid && in_unit_end && pass_kind == PASS_P8),
        .in_tag   (in_final),
        .in_re    ({in_re[QUAD-1:0], hold_re}),
        .in_im    ({in_im[QUAD-1:0], hold_im}),
        .in_shift (pass_shift),
        .out_valid(out_valid),
        .out_tag  (out_tag),
        .out_re   (out_re),
        .out_im   (out_im),
        .out_sat  (out_sat)
    );

    // Second half is written one clock after the first
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        rest_pending <= 1'b0;
        rest_final   <= 1'b0;
      end else begin
        rest_pending <= out_valid;
        rest_final   <= out_valid && out_tag[0];
      end
    end

    always_ff @(posedge clk) begin
      if (out_valid) begin
        rest_re <= out_re[7:4];
        rest_im <= out_im[7:4];
      end
    end

    assign pow2_step  = out_valid || rest_pending;
    assign pow2_final = rest_final;
    assign pow2_re    = rest_pending ? rest_re : out_re[3:0];
    assign pow2_im    = rest_pending ? rest_im : out_im[3:0];
    assign pow2_sat   = out_valid && out_sat;

  end else begin : gen_wide

    // Four steps of four points feed one 16-point module
    quad_t [      2:0]             hold_re;
    quad_t [      2:0]             hold_im;
    logic                          p16_valid;
    logic  [TAG_W-1:0]             p16_tag;
    logic  [     15:0][DATA_W-1:0] p16_re;
    logic  [     15:0][DATA_W-1:0] p16_im;
    logic                          p16_sat;
    logic                          p2_valid;
    logic  [TAG_W-1:0]             p2_tag;
    quad_t                         p2_re;
    quad_t                         p2_im;
    logic                          p2_sat;
    quad_t [      2:0]             rest_re;
    quad_t [      2:0]             rest_im;
    logic  [      2:0]             rest_pending;
    logic  [      2:0]             rest_final;

    always_ff @(posedge clk) begin
      if (in_valid && !in_unit_end) begin
        hold_re <= {in_re[QUAD-1:0], hold_re[2:1]};
        hold_im <= {in_im[QUAD-1:0], hold_im[2:1]};
      end
    end

    aq_xf_p16 #(
        .TAG_W(TAG_W)
    ) u_p16 (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (in_valid && in_unit_end && pass_kind == PASS_P16),
        .in_tag   (in_final),
        .in_re    ({in_re[QUAD-1:0], hold_re}),
        .in_im    ({in_im[QUAD-1:0], hold_im}),
        .in_shift (pass_shift),
        .out_valid(p16_valid),
        .out_tag  (p16_tag),
        .out_re   (p16_re),
        .out_im   (p16_im),
        .out_sat  (p16_sat)
    );

    aq_xf_p2 #(
        .TAG_W(TAG_W)
    ) u_p2 (
        .clk       (clk),
        .rst_n     (rst_n),
        .in_valid  (in_valid && pass_kind == PASS_P2),
        .in_tag    (in_final),
        .in_re     (in_re[QUAD-1:0]),
        .in_im     (in_im[QUAD-1:0]),
        .in_twiddle(in_p2_twiddle),
        .in_shift  (pass_shift),
        .out_valid (p2_valid),
        .out_tag   (p2_tag),
        .out_re    (p2_re),
        .out_im    (p2_im),
        .out_sat   (p2_sat)
    );

    // Quarters 1 to 3 follow on the next three clocks
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        rest_pending <= '0;
        rest_final   <= '0;
      end else if (p16_valid) begin
        rest_pending <= 3'b111;
        rest_final   <= {p16_tag[0], 2'b00};
      end else begin
        rest_pending <= {1'b0, rest_pending[2:1]};
        rest_final   <= {1'b0, rest_final[2:1]};
      end
    end

    always_ff @(posedge clk) begin
      if (p16_valid) begin
        rest_re <= {p16_re[15:12], p16_re[11:8], p16_re[7:4]};
        rest_im <= {p16_im[15:12], p16_im[11:8], p16_im[7:4]};
      end else begin
        rest_re <= {rest_re[2], rest_re[2:1]};
        rest_im <= {rest_im[2], rest_im[2:1]};
      end
    end

    always_comb begin
      pow2_step  = p16_valid || rest_pending[0] || p2_valid;
      pow2_final = rest_final[0] || (p2_valid && p2_tag[0]);
      pow2_sat   = (p16_valid && p16_sat) || (p2_valid && p2_sat);
      if (p2_valid) begin
        pow2_re = p2_re;
        pow2_im = p2_im;
      end else if (rest_pending[0]) begin
        pow2_re = rest_re[0];
        pow2_im = rest_im[0];
      end else begin
        pow2_re = p16_re[3:0];
        pow2_im = p16_im[3:0];
      end
    end

  end

  // ---------------------------------------------------------------------------
  // Write steps
  // ---------------------------------------------------------------------------
  always_comb begin
    if (r5_out_valid) begin
      wr_step  = 1'b1;
      wr_final = r5_out_tag[0];
      wr_re    = r5_out_re;
      wr_im    = r5_out_im;
    end else begin
      wr_step  = pow2_step;
      wr_final = pow2_final;
      wr_re    = {{DATA_W{1'b0}}, pow2_re};
      wr_im    = {{DATA_W{1'b0}}, pow2_im};
    end
  end

  assign sat = (r5_out_valid && r5_out_sat) || pow2_sat;

endmodule
