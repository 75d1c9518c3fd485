// =============================================================================
// aq_ram_sp_asap7.sv  Single-port RAM tiled onto ASAP7 fakeram macros
// =============================================================================

module aq_ram_sp_asap7 #(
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

  if (READ_LATENCY < 1 || READ_LATENCY > 3) begin : gen_latency_check
    $error("aq_ram_sp_asap7 needs READ_LATENCY of 1 to 3");
  end

  logic [MACRO_ADDR_W-1:0] low_addr;
  logic [       ROW_W-1:0] row;
  logic [    PADDED_W-1:0] padded_wr_data;
  logic                    read;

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

  assign read = en && !we;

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
  // behavioral wrapper keeps its last read. Every register after the macros
  // therefore loads only the word of a read, which gives the same behavior.
  logic read_fresh;

  always_ff @(posedge clk) begin
    read_fresh <= read;
  end

  if (READ_LATENCY == 3) begin : gen_two_levels
    // -------------------------------------------------------------------------
    // Row groups
    // -------------------------------------------------------------------------
    // The row multiplexer is split into groups of four rows, each with its own
    // registered select and word register, so a macro output only crosses its
    // group before a register. The group words then meet in the output
    // register.
    localparam int GROUP_ROWS = 4;
    localparam int SELECT_W = $clog2(GROUP_ROWS);
    localparam int GROUPS = (ROWS + GROUP_ROWS - 1) / GROUP_ROWS;
    localparam int GROUP_W = GROUPS > 1 ? $clog2(GROUPS) : 1;
    localparam int INDEX_W = $clog2(GROUPS * GROUP_ROWS);

    logic [INDEX_W-1:0]            row_index;
    logic [GROUP_W-1:0]            group;
    logic [GROUP_W-1:0]            read_group;
    logic [GROUP_W-1:0]            word_group;
    logic [ GROUPS-1:0][WIDTH-1:0] group_word;

    always_comb begin
      row_index            = '0;
      row_index[ROW_W-1:0] = row;
    end

    if (GROUPS > 1) begin : gen_group
      assign group = row_index[INDEX_W-1:SELECT_W];
    end else begin : gen_one_group
      assign group = '0;
    end

    for (genvar g = 0; g < GROUPS; g++) begin : gen_groups
      localparam int FIRST = g * GROUP_ROWS;
      localparam int COUNT = ROWS - FIRST < GROUP_ROWS ? ROWS - FIRST : GROUP_ROWS;

      logic [GROUP_ROWS-1:0][WIDTH-1:0] rows;
      logic                             fresh;
      logic [  SELECT_W-1:0]            select;
      logic [     WIDTH-1:0]            word;

      for (genvar r = 0; r < GROUP_ROWS; r++) begin : gen_group_rows
        if (r < COUNT) begin : gen_used
          assign rows[r] = macro_rd_data[FIRST+r][WIDTH-1:0];
        end else begin : gen_unused
          assign rows[r] = '0;
        end
      end

      always_ff @(posedge clk) begin
        fresh <= read && group == GROUP_W'(g);
        if (read) begin
          select <= row_index[SELECT_W-1:0];
        end
      end

      always_ff @(posedge clk) begin
        if (fresh) begin
          word <= rows[select];
        end
      end

      assign group_word[g] = word;
    end

    always_ff @(posedge clk) begin
      if (read) begin
        read_group <= group;
      end
      if (read_fresh) begin
        word_group <= read_group;
      end
    end

    always_ff @(posedge clk) begin
      rd_data <= group_word[word_group];
    end
  end else begin : gen_one_level
    // -------------------------------------------------------------------------
    // Whole row multiplexer
    // -------------------------------------------------------------------------
    // The row select is registered, so the multiplexer is the only logic after
    // the macro.
    logic [ROW_W-1:0] read_row;
    logic [WIDTH-1:0] read_word;

    always_ff @(posedge clk) begin
      if (read) begin
        read_row <= row;
      end
    end

    assign read_word = macro_rd_data[read_row][WIDTH-1:0];

    if (READ_LATENCY == 2) begin : gen_registered
      always_ff @(posedge clk) begin
        if (read_fresh) begin
          rd_data <= read_word;
        end
      end
    end else begin : gen_held
      logic [WIDTH-1:0] held_word;

      always_ff @(posedge clk) begin
        if (read_fresh) begin
          held_word <= read_word;
        end
      end

      assign rd_data = read_fresh ? read_word : held_word;
    end
  end

endmodule
