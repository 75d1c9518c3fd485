// =============================================================================
// aq_ram_1r1w.sv  One-read one-write RAM wrapper
// =============================================================================

module aq_ram_1r1w #(
    parameter int DEPTH,
    parameter int WIDTH
) (
    input  logic                     clk,
    input  logic                     wr_en,
    input  logic [$clog2(DEPTH)-1:0] wr_addr,
    input  logic [        WIDTH-1:0] wr_data,
    input  logic                     rd_en,
    input  logic [$clog2(DEPTH)-1:0] rd_addr,
    output logic [        WIDTH-1:0] rd_data
);

  // Synthesis on ASAP7 maps arrays over 4,096 bits to macros
`ifdef AQ_ASAP7
  localparam bit USE_MACROS = DEPTH * WIDTH > 4096;
`else
  localparam bit USE_MACROS = 1'b0;
`endif

  if (USE_MACROS) begin : gen_macros
    aq_ram_1r1w_asap7 #(
        .DEPTH(DEPTH),
        .WIDTH(WIDTH)
    ) u_macros (
        .clk    (clk),
        .wr_en  (wr_en),
        .wr_addr(wr_addr),
        .wr_data(wr_data),
        .rd_en  (rd_en),
        .rd_addr(rd_addr),
        .rd_data(rd_data)
    );
  end else begin : gen_model
    // -------------------------------------------------------------------------
    // Behavioral model
    // -------------------------------------------------------------------------
    logic [WIDTH-1:0] mem[DEPTH];

    always_ff @(posedge clk) begin
      if (wr_en) begin
        mem[wr_addr] <= wr_data;
      end
    end

    always_ff @(posedge clk) begin
      if (rd_en) begin
        rd_data <= mem[rd_addr];
      end
    end
  end

endmodule
