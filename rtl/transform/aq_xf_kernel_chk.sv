// =============================================================================
// aq_xf_kernel_chk.sv  Assertions for the transform kernels
// =============================================================================

module aq_xf_kernel_chk #(
    parameter int TAG_W   = 1,
    parameter int LATENCY = 1
) (
    input logic             clk,
    input logic             rst_n,
    input logic             in_valid,
    input logic [TAG_W-1:0] in_tag,
    input logic             in_legal,
    input logic             out_valid,
    input logic [TAG_W-1:0] out_tag
);

  logic [LATENCY-1:0] expected_valid;
  logic [TAG_W-1:0] expected_tag[LATENCY];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      expected_valid <= '0;
    end else begin
      expected_valid <= {expected_valid[LATENCY-2:0], in_valid};
    end
  end

  always_ff @(posedge clk) begin
    expected_tag[0] <= in_tag;
    for (int i = 1; i < LATENCY; i++) begin
      expected_tag[i] <= expected_tag[i-1];
    end
  end

  // ---------------------------------------------------------------------------
  // Inputs
  // ---------------------------------------------------------------------------
  twiddle_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> in_legal);

  // ---------------------------------------------------------------------------
  // Fixed latency
  // ---------------------------------------------------------------------------
  no_output_after_reset :
  assert property (@(posedge clk) !rst_n |=> !out_valid);

  valid_after_latency :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid == expected_valid[LATENCY-1]);

  tag_after_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
    out_valid |-> out_tag == expected_tag[LATENCY-1]);

endmodule

bind aq_xf_r5 aq_xf_kernel_chk #(
    .TAG_W  (TAG_W),
    .LATENCY(LATENCY)
) u_aq_xf_kernel_chk (
    .clk(clk),
    .rst_n(rst_n),
    .in_valid(in_valid),
    .in_tag(in_tag),
    .in_legal (
      (32'(in_twiddle[0]) < N2) && (32'(in_twiddle[1]) < N2) &&
      (32'(in_twiddle[2]) < N2) && (32'(in_twiddle[3]) < N2)),
    .out_valid(out_valid),
    .out_tag(out_tag)
);

bind aq_xf_p8 aq_xf_kernel_chk #(
    .TAG_W  (TAG_W),
    .LATENCY(LATENCY)
) u_aq_xf_kernel_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (in_valid),
    .in_tag   (in_tag),
    .in_legal (1'b1),
    .out_valid(out_valid),
    .out_tag  (out_tag)
);

bind aq_xf_p16 aq_xf_kernel_chk #(
    .TAG_W  (TAG_W),
    .LATENCY(LATENCY)
) u_aq_xf_kernel_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (in_valid),
    .in_tag   (in_tag),
    .in_legal (1'b1),
    .out_valid(out_valid),
    .out_tag  (out_tag)
);

bind aq_xf_p2 aq_xf_kernel_chk #(
    .TAG_W  (TAG_W),
    .LATENCY(LATENCY)
) u_aq_xf_kernel_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (in_valid),
    .in_tag   (in_tag),
    .in_legal (!in_twiddle[0][4] && !in_twiddle[1][4]),
    .out_valid(out_valid),
    .out_tag  (out_tag)
);
