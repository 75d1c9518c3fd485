// =============================================================================
// aq_ram_sp.sv  Single-port RAM wrapper
// =============================================================================

module aq_ram_sp #(
    parameter int DEPTH,
    parameter int WIDTH
) (
    input  logic                     clk,
    input  logic                     en,
    input  logic                     we,
    input  logic [$clog2(DEPTH)-1:0] addr,
    input  logic [        WIDTH-1:0] wr_data,
    output logic [        WIDTH-1:0] rd_data
);

  // ---------------------------------------------------------------------------
  // Behavioral model
  // ---------------------------------------------------------------------------
  logic [WIDTH-1:0] mem[DEPTH];

  always_ff @(posedge clk) begin
    if (en) begin
      if (we) begin
        mem[addr] <= wr_data;
      end else begin
        rd_data <= mem[addr];
      end
    end
  end

endmodule
