// =============================================================================
// aq_pkg.sv  Shared constants, types and build functions
// =============================================================================

package aq_pkg;

  // ---------------------------------------------------------------------------
  // Arithmetic widths
  // ---------------------------------------------------------------------------
  localparam int LANES = 5;  // points per lane beat
  localparam int DATA_W = 20;  // working I and Q
  localparam int SPEC_W = 16;  // stored spectrum I and Q
  localparam int COEF_W = 18;  // twiddles and Winograd constants
  localparam int EXP_W = 8;  // signed block exponent
  localparam int SHIFT_W = 6;  // signed per-pass shift
  localparam int PHASE_W = 32;  // carrier and code NCO phase
  localparam int EPOCH_W = 32;
  localparam int CELLS = 42;
  localparam int CELL_W = 6;
  localparam int POWER_W = 32;  // record mantissas
  localparam int POS_W = 16;  // sample or frequency position
  localparam int BLOCKS_W = 7;  // integration length T
  localparam int CAP_BLOCKS_W = 8;  // one-shot capture length K
  localparam int SLOT_W = 4;  // spectrum slot number
  localparam int ACC_SLOT_W = 3;  // accumulator cell number
  localparam int BIN_SHIFT_W = 5;  // signed Doppler bin shift
  localparam int RATIO_W = 16;  // peak-to-floor threshold, UQ8.8
  localparam int SEQ_W = 32;  // job sequence number
  localparam int JOB_TAG_W = 16;
  localparam int RING_INDEX_W = 16;
  localparam int RECORD_WORDS = 4;
  localparam int DESC_WORDS = 4;
  localparam int SNAP_ADDR_W = 16;  // 40,000 words in both builds
  localparam int CHIP_ADDR_W = 8;  // two codes of up to 160 words

  // ---------------------------------------------------------------------------
  // Bus widths
  // ---------------------------------------------------------------------------
  localparam int AXI_ADDR_W = 32;
  localparam int AXI_DATA_W = 64;
  localparam int AXI_ID_W = 4;
  localparam int AXIL_ADDR_W = 12;
  localparam int AXIL_DATA_W = 32;
  localparam int MAX_BURST = 16;

  // ---------------------------------------------------------------------------
  // Build functions (wideband = 1 selects the 20,000-point build)
  // ---------------------------------------------------------------------------
  localparam int R5_DIGITS_FULL = 4;

  function automatic int n1_of(input bit wideband);
    return wideband ? 32 : 8;
  endfunction

  function automatic int pow5(input int digits);
    int value;
    value = 1;
    for (int i = 0; i < digits; i++) value = value * 5;
    return value;
  endfunction

  function automatic int points_of(input int n1, input int r5_digits);
    return n1 * pow5(r5_digits);
  endfunction

  function automatic int code_len_of(input bit wideband);
    return wideband ? 10230 : 1023;
  endfunction

  function automatic int samples_per_word_of(input bit wideband);
    return wideband ? 8 : 32;
  endfunction

  function automatic int sample_bits_of(input bit wideband);
    return wideband ? 8 : 2;
  endfunction

  function automatic int ring_blocks_of(input bit wideband);
    return wideband ? 16 : 256;
  endfunction

  function automatic int max_blocks_of(input bit wideband);
    return wideband ? 15 : 64;
  endfunction

  function automatic int slots_of(input bit wideband);
    return wideband ? 4 : 16;
  endfunction

  function automatic int acc_cells_of(input bit wideband);
    return wideband ? 1 : 7;
  endfunction

  // Second-peak exclusion: floor(N / L) samples
  function automatic int exclusion_of(input bit wideband);
    return wideband ? 1 : 4;
  endfunction

  // Chip words of 64 chips per code
  function automatic int chip_words_of(input bit wideband);
    return (code_len_of(wideband) + 63) / 64;
  endfunction

  // Blocks between block starts that fall on a snapshot word: 4 narrowband,
  // 1 wideband
  function automatic int align_blocks_of(input bit wideband);
    int points;
    int group;
    points = points_of(n1_of(wideband), R5_DIGITS_FULL);
    group  = 1;
    while ((group * points) % samples_per_word_of(wideband) != 0) group = group * 2;
    return group;
  endfunction

  function automatic int snapshot_words_of(input bit wideband);
    return ring_blocks_of(wideband) * points_of(n1_of(wideband), R5_DIGITS_FULL) /
        samples_per_word_of(wideband);
  endfunction

  // ---------------------------------------------------------------------------
  // Transform kinds
  // ---------------------------------------------------------------------------
  typedef enum logic [1:0] {
    XF_CODE = 2'd0,
    XF_DATA = 2'd1,
    XF_CORR = 2'd2
  } xform_kind_e;

  // ---------------------------------------------------------------------------
  // Record status codes and flags
  // ---------------------------------------------------------------------------
  typedef enum logic [7:0] {
    ST_OK               = 8'd0,
    ST_DESC_ERROR       = 8'd1,
    ST_CODE_ERROR       = 8'd2,
    ST_BAD_DESCRIPTOR   = 8'd3,
    ST_DATA_UNAVAILABLE = 8'd4,
    ST_ABORTED          = 8'd5
  } status_e;

  localparam int FLAG_DETECT = 0;
  localparam int FLAG_SATURATED = 1;
  localparam int FLAG_ZERO_POWER = 2;
  localparam int FLAGS_W = 8;

  // ---------------------------------------------------------------------------
  // Interrupt and event bits
  // ---------------------------------------------------------------------------
  localparam int IRQ_BITS             = 8;
  localparam int IRQ_RECORD           = 0;
  localparam int IRQ_ERROR            = 1;
  localparam int IRQ_CAPTURE_DONE     = 2;
  localparam int IRQ_CAPTURE_OVERFLOW = 3;
  localparam int IRQ_ABORT_DROPPED    = 4;
  localparam int IRQ_CAPTURE_GAP      = 5;
  localparam int IRQ_OVERRUN          = 6;
  localparam int IRQ_ZERO_POWER       = 7;

  // ---------------------------------------------------------------------------
  // Capture modes
  // ---------------------------------------------------------------------------
  typedef enum logic [1:0] {
    CAP_STOP       = 2'd0,
    CAP_CONTINUOUS = 2'd1,
    CAP_ONE_SHOT   = 2'd2
  } capture_mode_e;

  // ---------------------------------------------------------------------------
  // Snapshot reads
  // ---------------------------------------------------------------------------
  // Two registers follow the snapshot macros, so no macro output leaves the
  // capture unit, and the capture registers the request before the RAM
  localparam int SNAP_RAM_LATENCY  = 3;
  localparam int SNAP_READ_LATENCY = SNAP_RAM_LATENCY + 1;  // grant to rvalid

endpackage
