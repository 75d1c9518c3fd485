// =============================================================================
// aq_replica_code.sv  Code NCO of one code lane
// =============================================================================

module aq_replica_code
  import aq_pkg::*;
#(
    parameter bit               WIDEBAND       = 1'b0,
    parameter int               START_CHIP     = 0,
    parameter logic [PHASE_W:0] START_FRACTION = '0,
    parameter logic [PHASE_W:0] CODE_RATE      = '0
) (
    input logic clk,
    input logic rst_n,

    input  logic                  init,
    input  logic                  advance,
    input  logic [AXI_DATA_W-1:0] head_word,
    output logic                  word_done,

    // chip of the advanced sample, one clock after its advance
    output logic chip
);

  localparam int CODE_LEN = code_len_of(WIDEBAND);
  localparam int CHIP_INDEX_W = $clog2(CODE_LEN);
  localparam int CHIP_BIT_W = $clog2(AXI_DATA_W);
  localparam logic [CHIP_INDEX_W-1:0] LAST_CHIP = CHIP_INDEX_W'(CODE_LEN - 1);
  localparam logic [CHIP_BIT_W-1:0] LAST_BIT = '1;

  // Fraction and carry of the sample after the lane's first
  localparam logic [PHASE_W:0] START_AHEAD = START_FRACTION + CODE_RATE;

  // ---------------------------------------------------------------------------
  // Code NCO
  // ---------------------------------------------------------------------------
  // The accumulator runs one sample ahead of the chip counter, so the carry
  // into the chip counter comes from a flop and the wrap at L costs only an
  // increment and a compare.
  logic [     PHASE_W-1:0] fraction;
  logic                    carry;
  logic [CHIP_INDEX_W-1:0] chip_index;
  logic                    last;
  logic [CHIP_INDEX_W-1:0] chip_next;
  logic [     PHASE_W-1:0] rate;

  assign rate      = CODE_RATE[PHASE_W-1:0];
  assign chip_next = !carry ? chip_index : last ? '0 : chip_index + 1'b1;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fraction   <= '0;
      carry      <= 1'b0;
      chip_index <= '0;
      last       <= 1'b0;
    end else if (init) begin
      fraction   <= START_AHEAD[PHASE_W-1:0];
      carry      <= START_AHEAD[PHASE_W];
      chip_index <= CHIP_INDEX_W'(START_CHIP);
      last       <= (START_CHIP == CODE_LEN - 1);
    end else if (advance) begin
      {carry, fraction} <= {1'b0, fraction} + {1'b0, rate};
      chip_index        <= chip_next;
      last              <= (chip_next == LAST_CHIP);
    end
  end

  assign word_done = carry && (last || chip_index[CHIP_BIT_W-1:0] == LAST_BIT);

  always_ff @(posedge clk) begin
    chip <= head_word[chip_index[CHIP_BIT_W-1:0]];
  end

endmodule
