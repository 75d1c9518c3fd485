// =============================================================================
// aq_xf_kernel_pipe.sv  Kernel valid, tag and shift pipelines
// =============================================================================

module aq_xf_kernel_pipe #(
    parameter int TAG_W         = 1,
    parameter int LATENCY       = 2,
    parameter int SHIFT_LATENCY = 1
) (
    input  logic                              clk,
    input  logic                              rst_n,
    input  logic                              in_valid,
    input  logic        [          TAG_W-1:0] in_tag,
    input  logic signed [aq_pkg::SHIFT_W-1:0] in_shift,
    output logic                              out_valid,
    output logic        [          TAG_W-1:0] out_tag,
    output logic signed [aq_pkg::SHIFT_W-1:0] out_shift
);

  import aq_pkg::SHIFT_W;

  if (LATENCY < 2) begin : g_bad_latency
    $error("aq_xf_kernel_pipe: LATENCY must be at least 2");
  end
  if (SHIFT_LATENCY < 1 || SHIFT_LATENCY > LATENCY) begin : g_bad_shift_latency
    $error("aq_xf_kernel_pipe: SHIFT_LATENCY must be from 1 to LATENCY");
  end

  // ---------------------------------------------------------------------------
  // Valid
  // ---------------------------------------------------------------------------
  logic [LATENCY-1:0] valid_pipe;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_pipe <= '0;
    end else begin
      valid_pipe <= {valid_pipe[LATENCY-2:0], in_valid};
    end
  end

  assign out_valid = valid_pipe[LATENCY-1];

  // ---------------------------------------------------------------------------
  // Tag and shift
  // ---------------------------------------------------------------------------
  aq_xf_delay #(
      .WIDTH(TAG_W),
      .DEPTH(LATENCY)
  ) u_tag_delay (
      .clk     (clk),
      .in_data (in_tag),
      .out_data(out_tag)
  );

  aq_xf_delay #(
      .WIDTH(SHIFT_W),
      .DEPTH(SHIFT_LATENCY)
  ) u_shift_delay (
      .clk     (clk),
      .in_data (in_shift),
      .out_data(out_shift)
  );

endmodule
