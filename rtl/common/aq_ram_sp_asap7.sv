// =============================================================================
// aq_ram_sp_asap7.sv  Single-port RAM tiled onto ASAP7 fakeram macros
// =============================================================================

module aq_ram_sp_asap7 #(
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
  // Tiling
  // ---------------------------------------------------------------------------
  localparam int MACRO_DEPTH = 2048;
  localparam int MACRO_WIDTH = 39;
  localparam int MACRO_ADDR_W = 11;
  localparam int ADDR_W = $clog2(DEPTH);
  localparam int ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam int COLUMNS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam int ROW_W = ROWS > 1 ? $clog2(ROWS) : 1;
  localparam int LOW_W = ADDR_W < MACRO_ADDR_W ? ADDR_W : MACRO_ADDR_W;
  localparam int PADDED_W = COLUMNS * MACRO_WIDTH;

  logic [MACRO_ADDR_W-1:0] low_addr;
  logic [       ROW_W-1:0] row;
  logic [    PADDED_W-1:0] padded_wr_data;

  always_comb begin
    low_addr                  = '0;
    low_addr[LOW_W-1:0]       = addr[LOW_W-1:0];
    padded_wr_data            = '0;
    padded_wr_data[WIDTH-1:0] = wr_data;
  end

  if (ROWS > 1) begin : gen_row
    assign row = ROW_W'(addr >> MACRO_ADDR_W);
  end else begin : gen_one_row
    assign row = '0;
  end

  // ---------------------------------------------------------------------------
  // Macros
  // ---------------------------------------------------------------------------
  logic [ROWS-1:0][PADDED_W-1:0] macro_rd_data;

  for (genvar r = 0; r < ROWS; r++) begin : gen_rows
    logic row_enable;

    assign row_enable = en && (row == ROW_W'(r));

    for (genvar c = 0; c < COLUMNS; c++) begin : gen_columns
      fakeram7_2048x39 u_macro (
          .clk   (clk),
          .ce_in (row_enable),
          .we_in (we),
          .addr_in(low_addr),
          .wd_in (padded_wr_data[c*MACRO_WIDTH+:MACRO_WIDTH]),
          .rd_out(macro_rd_data[r][c*MACRO_WIDTH+:MACRO_WIDTH])
      );
    end
  end

  // ---------------------------------------------------------------------------
  // Read select and hold
  // ---------------------------------------------------------------------------
  // The macro output is undefined after a write or an idle cycle, while the
  // behavioral wrapper keeps its last read. A holding register gives the same
  // behavior, and the row select is registered so the output mux is the only
  // logic after the macro.
  logic             read_fresh;
  logic [ROW_W-1:0] read_row;
  logic [WIDTH-1:0] read_word;
  logic [WIDTH-1:0] held_word;

  always_ff @(posedge clk) begin
    read_fresh <= en && !we;
    if (en && !we) begin
      read_row <= row;
    end
  end

  assign read_word = macro_rd_data[read_row][WIDTH-1:0];

  always_ff @(posedge clk) begin
    if (read_fresh) begin
      held_word <= read_word;
    end
  end

  assign rd_data = read_fresh ? read_word : held_word;

endmodule
