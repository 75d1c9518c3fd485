// =============================================================================
// aq_ram_sp.sv  Single-port RAM wrapper
// =============================================================================

module aq_ram_sp #(
    parameter int DEPTH,
    parameter int WIDTH,
    parameter int READ_LATENCY = 1
) (
    input  logic                     clk,
    input  logic                     en,
    input  logic                     we,
    input  logic [$clog2(DEPTH)-1:0] addr,
    input  logic [        WIDTH-1:0] wr_data,
    output logic [        WIDTH-1:0] rd_data
);

  // Synthesis on ASAP7 maps arrays over 4,096 bits to macros
`ifdef AQ_ASAP7
  localparam bit USE_MACROS = DEPTH * WIDTH > 4096;
`else
  localparam bit USE_MACROS = 1'b0;
`endif

  if (USE_MACROS) begin : gen_macros
    aq_ram_sp_asap7 #(
        .DEPTH       (DEPTH),
        .WIDTH       (WIDTH),
        .READ_LATENCY(READ_LATENCY)
    ) u_macros (
        .clk    (clk),
        .en     (en),
        .we     (we),
        .addr   (addr),
        .wr_data(wr_data),
        .rd_data(rd_data)
    );
  end else begin : gen_model
    // -------------------------------------------------------------------------
    // Behavioral model
    // -------------------------------------------------------------------------
    logic [WIDTH-1:0] mem       [DEPTH];
    logic [WIDTH-1:0] read_word;

    always_ff @(posedge clk) begin
      if (en) begin
        if (we) begin
          mem[addr] <= wr_data;
        end else begin
          read_word <= mem[addr];
        end
      end
    end

    // Later read stages delay the held word as it is
    if (READ_LATENCY > 1) begin : gen_delay
      logic [READ_LATENCY-2:0][WIDTH-1:0] delay;

      always_ff @(posedge clk) begin
        delay[0] <= read_word;
        for (int stage = 1; stage < READ_LATENCY - 1; stage++) begin
          delay[stage] <= delay[stage-1];
        end
      end

      assign rd_data = delay[READ_LATENCY-2];
    end else begin : gen_direct
      assign rd_data = read_word;
    end
  end

endmodule
