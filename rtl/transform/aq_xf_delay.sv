// =============================================================================
// aq_xf_delay.sv  Data delay line without reset
// =============================================================================

module aq_xf_delay #(
    parameter int WIDTH = 1,
    parameter int DEPTH = 1
) (
    input  logic             clk,
    input  logic [WIDTH-1:0] in_data,
    output logic [WIDTH-1:0] out_data
);

  if (DEPTH < 1) begin : g_bad_depth
    $error("aq_xf_delay: DEPTH must be at least 1");
  end

  logic [WIDTH-1:0] stages[DEPTH];

  always_ff @(posedge clk) begin
    stages[0] <= in_data;
    for (int i = 1; i < DEPTH; i++) begin
      stages[i] <= stages[i-1];
    end
  end

  assign out_data = stages[DEPTH-1];

endmodule
