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
    output logic [           1:0] word_generation
);

  localparam int SAMPLES_PER_WORD = samples_per_word_of(WIDEBAND);
  localparam int SAMPLE_BITS = sample_bits_of(WIDEBAND);
  localparam int FILL_W = $clog2(SAMPLES_PER_WORD);
  localparam logic [FILL_W-1:0] LAST_SAMPLE = FILL_W'(SAMPLES_PER_WORD - 1);

  logic [AXI_DATA_W-SAMPLE_BITS-1:0] assembly;
  logic [                FILL_W-1:0] fill;
  logic                              start_pending;
  logic                              overflow_pending;
  logic [                       1:0] stream_generation;
  logic                              restart;
  logic [                FILL_W-1:0] fill_base;
  logic                              word_dropped;

  // A new generation starts a new stream with the sample of this clock
  assign restart      = (generation != stream_generation);
  assign fill_base    = restart ? '0 : fill;
  assign word_dropped = word_valid && !word_ready && !fifo_in_reset;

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

  // ---------------------------------------------------------------------------
  // Stream control and word output
  // ---------------------------------------------------------------------------
  always_ff @(posedge fe_clk) begin
    if (!fe_rst_n) begin
      fill              <= '0;
      start_pending     <= 1'b1;
      overflow_pending  <= 1'b0;
      stream_generation <= '0;
      word_valid        <= 1'b0;
      word_start        <= 1'b0;
      word_overflow     <= 1'b0;
      word_generation   <= '0;
    end else begin
      word_valid <= 1'b0;

      if (!enable || fifo_in_reset) begin
        fill             <= '0;
        start_pending    <= 1'b1;
        overflow_pending <= 1'b0;
      end else begin
        if (restart) begin
          stream_generation <= generation;
          start_pending     <= 1'b1;
          overflow_pending  <= 1'b0;
          fill              <= '0;
        end

        if (fe_valid) begin
          fill <= fill_base + 1'b1;
          if (fill_base == LAST_SAMPLE) begin
            fill             <= '0;
            word_valid       <= 1'b1;
            word_start       <= start_pending || restart;
            word_overflow    <= overflow_pending && !restart;
            word_generation  <= generation;
            start_pending    <= 1'b0;
            overflow_pending <= 1'b0;
          end
        end

        // The word offered in the last clock found the FIFO full. It is lost,
        // so the word now being packed opens a new stream.
        if (word_dropped && !restart) begin
          start_pending    <= 1'b1;
          overflow_pending <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge fe_clk) begin
    if (fe_valid && fill_base == LAST_SAMPLE) begin
      word_data <= {fe_data[SAMPLE_BITS-1:0], assembly};
    end
  end

endmodule
