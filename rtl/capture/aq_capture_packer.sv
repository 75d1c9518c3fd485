// =============================================================================
// aq_capture_packer.sv  Front-end sample packing into snapshot words
// =============================================================================

module aq_capture_packer
  import aq_pkg::*;
#(
    parameter bit WIDEBAND = 1'b0
) (
    input logic fe_clk,
    input logic fe_rst_n,

    // front-end samples
    input logic       fe_valid,
    input logic [7:0] fe_data,

    // stream control from the clk domain, synchronized
    input logic       enable,
    input logic [1:0] generation,

    // words towards the sample FIFO
    input  logic                  fifo_in_reset,
    output logic                  word_valid,
    input  logic                  word_ready,
    output logic [AXI_DATA_W-1:0] word_data,
    output logic                  word_start,
    output logic                  word_overflow,
    output logic                  word_partial,
    output logic [           1:0] word_generation
);

  localparam int POINTS = points_of(n1_of(WIDEBAND), R5_DIGITS_FULL);
  localparam int SAMPLES_PER_WORD = samples_per_word_of(WIDEBAND);
  localparam int SAMPLE_BITS = sample_bits_of(WIDEBAND);
  localparam int FILL_W = $clog2(SAMPLES_PER_WORD);
  localparam logic [FILL_W-1:0] LAST_SAMPLE = FILL_W'(SAMPLES_PER_WORD - 1);
  localparam int GROUP_BLOCKS = align_blocks_of(WIDEBAND);
  localparam int GROUP_WORDS = GROUP_BLOCKS * POINTS / SAMPLES_PER_WORD;
  localparam int GROUP_WORD_W = $clog2(GROUP_WORDS);
  localparam logic [GROUP_WORD_W-1:0] LAST_GROUP_WORD = GROUP_WORD_W'(GROUP_WORDS - 1);

  // A block whose last sample is not the last of its word ends inside it
  function automatic logic ends_inside(input logic [GROUP_WORD_W-1:0] word,
                                       input logic [FILL_W-1:0] slot);
    logic found;
    found = 1'b0;
    for (int block = 1; block <= GROUP_BLOCKS; block++) begin
      if ((block * POINTS) % SAMPLES_PER_WORD != 0 &&
          word == GROUP_WORD_W'((block * POINTS - 1) / SAMPLES_PER_WORD) &&
          slot == FILL_W'((block * POINTS - 1) % SAMPLES_PER_WORD)) begin
        found = 1'b1;
      end
    end
    return found;
  endfunction

  logic [AXI_DATA_W-SAMPLE_BITS-1:0] assembly;
  logic [                FILL_W-1:0] fill;
  logic [          GROUP_WORD_W-1:0] group_word;
  logic                              start_pending;
  logic                              overflow_pending;
  logic [                       1:0] stream_generation;
  logic                              restart;
  logic                              word_dropped;
  logic                              dropped_now;
  logic [                FILL_W-1:0] fill_base;
  logic [          GROUP_WORD_W-1:0] word_base;
  logic                              start_base;
  logic                              overflow_base;
  logic                              word_full;
  logic                              block_end;
  logic [            AXI_DATA_W-1:0] packed_now;
  logic [                FILL_W-1:0] empty_slots;

  // A new generation starts a new stream with the sample of this clock. A
  // dropped word makes the word now being packed the first of a new stream.
  assign restart       = (generation != stream_generation);
  assign word_dropped  = word_valid && !word_ready && !fifo_in_reset;
  assign dropped_now   = word_dropped && !restart;
  assign fill_base     = restart ? '0 : fill;
  assign word_base     = (restart || dropped_now) ? '0 : group_word;
  assign start_base    = restart || dropped_now || start_pending;
  assign overflow_base = !restart && (dropped_now || overflow_pending);

  assign word_full     = fe_valid && fill_base == LAST_SAMPLE;
  assign block_end     = fe_valid && ends_inside(word_base, fill_base);

  // ---------------------------------------------------------------------------
  // Sample assembly
  // ---------------------------------------------------------------------------
  // Samples shift in from the top, so the first sample of a word ends in the
  // low bits once the word is full.
  always_ff @(posedge fe_clk) begin
    if (fe_valid) begin
      assembly <= {fe_data[SAMPLE_BITS-1:0], assembly[AXI_DATA_W-SAMPLE_BITS-1:SAMPLE_BITS]};
    end
  end

  // The narrowband sample has no use for the upper bits
  logic unused_data;
  assign unused_data = ^fe_data;

  // A word cut at a block end is shifted down so that its first sample is in
  // the low bits, as in a full word. The slots above the block end are
  // filled again by the same word once it is full.
  assign packed_now  = {fe_data[SAMPLE_BITS-1:0], assembly};
  assign empty_slots = LAST_SAMPLE - fill_base;

  always_ff @(posedge fe_clk) begin
    if (word_full || block_end) begin
      word_data <= packed_now >> (AXI_DATA_W'(empty_slots) << $clog2(SAMPLE_BITS));
    end
  end

  // ---------------------------------------------------------------------------
  // Stream control and word output
  // ---------------------------------------------------------------------------
  always_ff @(posedge fe_clk) begin
    if (!fe_rst_n) begin
      fill              <= '0;
      group_word        <= '0;
      start_pending     <= 1'b1;
      overflow_pending  <= 1'b0;
      stream_generation <= '0;
      word_valid        <= 1'b0;
      word_start        <= 1'b0;
      word_overflow     <= 1'b0;
      word_partial      <= 1'b0;
      word_generation   <= '0;
    end else begin
      word_valid <= 1'b0;

      if (!enable || fifo_in_reset) begin
        fill             <= '0;
        group_word       <= '0;
        start_pending    <= 1'b1;
        overflow_pending <= 1'b0;
      end else begin
        stream_generation <= generation;
        fill              <= fill_base;
        group_word        <= word_base;
        start_pending     <= start_base;
        overflow_pending  <= overflow_base;

        if (fe_valid) begin
          fill <= fill_base + 1'b1;
        end

        if (word_full) begin
          fill             <= '0;
          group_word       <= (word_base == LAST_GROUP_WORD) ? '0 : word_base + 1'b1;
          word_valid       <= 1'b1;
          word_start       <= start_base;
          word_overflow    <= overflow_base;
          word_partial     <= 1'b0;
          word_generation  <= generation;
          start_pending    <= 1'b0;
          overflow_pending <= 1'b0;
        end else if (block_end) begin
          word_valid      <= 1'b1;
          word_start      <= 1'b0;
          word_overflow   <= 1'b0;
          word_partial    <= 1'b1;
          word_generation <= generation;
        end
      end
    end
  end

endmodule
