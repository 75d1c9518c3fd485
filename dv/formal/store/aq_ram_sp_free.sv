// =============================================================================
// aq_ram_sp_free.sv  Single-port RAM with free read data, proofs only
// =============================================================================

// The proofs of the store's flags hold for any data the RAMs return, so the
// RAM is cut and its read port is left to the solver.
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

  (* anyseq *) logic [WIDTH-1:0] free_data;

  assign rd_data = free_data;

endmodule
