// =============================================================================
// aq_ram_1r1w_asap7.sv  One-read one-write RAM tiled onto ASAP7 register files
// =============================================================================

module aq_ram_1r1w_asap7 #(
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

  // ---------------------------------------------------------------------------
  // Tiling
  // ---------------------------------------------------------------------------
  localparam int MACRO_DEPTH = 128;
  localparam int MACRO_WIDTH = 64;
  localparam int MACRO_ADDR_W = 7;
  localparam int ADDR_W = $clog2(DEPTH);
  localparam int ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam int COLUMNS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam int ROW_W = ROWS > 1 ? $clog2(ROWS) : 1;
  localparam int LOW_W = ADDR_W < MACRO_ADDR_W ? ADDR_W : MACRO_ADDR_W;
  localparam int PADDED_W = COLUMNS * MACRO_WIDTH;

  // Bits past WIDTH in the last column are never written
  localparam logic [PADDED_W-1:0] WRITE_MASK = {PADDED_W{1'b1}} >> (PADDED_W - WIDTH);

  logic [MACRO_ADDR_W-1:0] wr_low_addr;
  logic [MACRO_ADDR_W-1:0] rd_low_addr;
  logic [       ROW_W-1:0] wr_row;
  logic [       ROW_W-1:0] rd_row;
  logic [    PADDED_W-1:0] padded_wr_data;

  always_comb begin
    wr_low_addr               = '0;
    rd_low_addr               = '0;
    wr_low_addr[LOW_W-1:0]    = wr_addr[LOW_W-1:0];
    rd_low_addr[LOW_W-1:0]    = rd_addr[LOW_W-1:0];
    padded_wr_data            = '0;
    padded_wr_data[WIDTH-1:0] = wr_data;
  end

  if (ROWS > 1) begin : gen_row
    assign wr_row = ROW_W'(wr_addr >> MACRO_ADDR_W);
    assign rd_row = ROW_W'(rd_addr >> MACRO_ADDR_W);
  end else begin : gen_one_row
    assign wr_row = '0;
    assign rd_row = '0;
  end

  // ---------------------------------------------------------------------------
  // Macros
  // ---------------------------------------------------------------------------
  logic [ROWS-1:0][PADDED_W-1:0] macro_rd_data;

  for (genvar r = 0; r < ROWS; r++) begin : gen_rows
    logic row_write;
    logic row_read;

    assign row_write = wr_en && (wr_row == ROW_W'(r));
    assign row_read  = rd_en && (rd_row == ROW_W'(r));

    for (genvar c = 0; c < COLUMNS; c++) begin : gen_columns
      fakeregfile_128x64 u_macro (
          .wclk     (clk),
          .wen_in   (row_write),
          .waddr_in (wr_low_addr),
          .wdata_in (padded_wr_data[c*MACRO_WIDTH+:MACRO_WIDTH]),
          .wmask_in (WRITE_MASK[c*MACRO_WIDTH+:MACRO_WIDTH]),
          .rclk     (clk),
          .ren_in   (row_read),
          .raddr_in (rd_low_addr),
          .rdata_out(macro_rd_data[r][c*MACRO_WIDTH+:MACRO_WIDTH])
      );
    end
  end

  // ---------------------------------------------------------------------------
  // Read select and hold
  // ---------------------------------------------------------------------------
  // The macro output is undefined after a cycle without a read, while the
  // behavioral wrapper keeps its last read. A holding register gives the same
  // behavior, and the row select is registered so the output mux is the only
  // logic after the macro.
  logic             read_fresh;
  logic [ROW_W-1:0] read_row;
  logic [WIDTH-1:0] read_word;
  logic [WIDTH-1:0] held_word;

  always_ff @(posedge clk) begin
    read_fresh <= rd_en;
    if (rd_en) begin
      read_row <= rd_row;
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
