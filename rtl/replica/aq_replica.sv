// =============================================================================
// aq_replica.sv  Code and carrier-wiped data lanes for the transform
// =============================================================================

module aq_replica
  import aq_pkg::*;
#(
    parameter bit WIDEBAND = 1'b0
) (
    input logic clk,
    input logic rst_n,

    aq_replica_cmd_if.replica cmd,
    aq_snap_rd_if.reader      snap,
    aq_chip_wr_if.store       chip_wr,
    aq_lane_if.source         lane
);

  // ---------------------------------------------------------------------------
  // Build figures
  // ---------------------------------------------------------------------------
  localparam int N1 = n1_of(WIDEBAND);
  localparam int N1_SHIFT = $clog2(N1);
  localparam int POINTS = points_of(N1, R5_DIGITS_FULL);
  localparam int BEATS = POINTS / LANES;
  localparam int INDEX_W = $clog2(BEATS);
  localparam int SAMPLES_PER_WORD = samples_per_word_of(WIDEBAND);
  localparam int WORD_SHIFT = $clog2(SAMPLES_PER_WORD);
  localparam int RING_BLOCKS = ring_blocks_of(WIDEBAND);
  localparam int RING_SLOT_W = $clog2(RING_BLOCKS);
  localparam int POSITION_W = $clog2(RING_BLOCKS * POINTS);
  localparam int SLOT_625_W = $clog2(RING_BLOCKS * 625);
  localparam int CODE_LEN = code_len_of(WIDEBAND);
  localparam int COUNT_W = $clog2(BEATS + 1);

  // Code rate word R = round(L / N 2^32) and offset word round(250 2^32 / fs)
  localparam longint PHASE_ONE = 64'd1 << PHASE_W;
  localparam longint POINTS_LONG = longint'(POINTS);
  localparam longint CODE_LEN_LONG = longint'(CODE_LEN);
  localparam longint CODE_RATE = (CODE_LEN_LONG * PHASE_ONE + POINTS_LONG / 2) / POINTS_LONG;
  localparam longint OFFSET_FREQ = (PHASE_ONE + 2 * POINTS_LONG) / (4 * POINTS_LONG);
  localparam logic [PHASE_W-1:0] ROUND_HALF = 1 << (PHASE_W - 11);

  // Code chips are +-2^16 and data values the sample times the 2^15 table. The
  // first radix-5 pass can grow a magnitude five times, so wideband data, up
  // to 8 sqrt(2) 2^15, take a first-pass shift of 2.
  localparam int CODE_EXP = -16;
  localparam int DATA_EXP = -15;
  localparam int DATA_SHIFT = WIDEBAND ? 2 : 0;
  localparam logic signed [DATA_W-1:0] CHIP_PLUS = DATA_W'(1 << -CODE_EXP);

  if (pow5(R5_DIGITS_FULL) != 625) begin : gen_size_check
    $error("aq_replica: the shift-add constants assume N2 = 625");
  end

  function automatic longint code_start(input int lane_index);
    return longint'(lane_index * BEATS) * CODE_RATE;
  endfunction

  function automatic int code_chip(input longint phase);
    return int'((phase >> PHASE_W) % CODE_LEN_LONG);
  endfunction

  // Chip words a code lane reads, with the wrap at L taken into account
  function automatic int code_words(input int lane_index);
    longint first;
    longint last;
    first = code_start(lane_index) >> PHASE_W;
    last  = (code_start(lane_index) + longint'(BEATS) * CODE_RATE - CODE_RATE) >> PHASE_W;
    if (last < CODE_LEN_LONG) return int'((last >> 6) - (first >> 6) + 1);
    return int'(((CODE_LEN_LONG - 1) >> 6) - (first >> 6) + 1 + ((last - CODE_LEN_LONG) >> 6) + 1);
  endfunction

  // ---------------------------------------------------------------------------
  // Source scaling
  // ---------------------------------------------------------------------------
  always_comb begin
    case (cmd.kind)
      XF_CODE: begin
        cmd.src_exp   = EXP_W'(CODE_EXP);
        cmd.src_shift = '0;
      end
      XF_DATA: begin
        cmd.src_exp   = EXP_W'(DATA_EXP);
        cmd.src_shift = SHIFT_W'(DATA_SHIFT);
      end
      default: begin
        cmd.src_exp   = '0;
        cmd.src_shift = '0;
      end
    endcase
  end

  // ---------------------------------------------------------------------------
  // Command
  // ---------------------------------------------------------------------------
  localparam int SETUP_STEPS = 6;

  logic                   busy;
  logic                   accept;
  logic                   code_mode;
  logic [RING_SLOT_W-1:0] slot;
  logic                   offset;
  logic [    PHASE_W-1:0] centre_freq;
  logic                   chip_buffer;
  logic [SETUP_STEPS-1:0] setup;
  logic                   init;
  logic                   last_out;

  assign accept    = cmd.start && !busy && (cmd.kind == XF_CODE || cmd.kind == XF_DATA);
  assign cmd.ready = !busy;
  assign init      = setup[SETUP_STEPS-1];
  assign last_out  = lane.valid && lane.index == INDEX_W'(BEATS - 1);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy      <= 1'b0;
      setup     <= '0;
      code_mode <= 1'b0;
    end else begin
      setup <= {setup[SETUP_STEPS-2:0], accept};
      if (accept) begin
        busy      <= 1'b1;
        code_mode <= (cmd.kind == XF_CODE);
      end else if (last_out) begin
        busy <= 1'b0;
      end
    end
  end

  // The slot is the epoch modulo the ring depth
  logic unused_epoch;
  assign unused_epoch = ^cmd.epoch[EPOCH_W-1:RING_SLOT_W];

  always_ff @(posedge clk) begin
    if (accept) begin
      slot        <= cmd.epoch[RING_SLOT_W-1:0];
      offset      <= cmd.offset;
      centre_freq <= cmd.centre_freq;
      chip_buffer <= cmd.chip_buffer;
    end
  end

  // ---------------------------------------------------------------------------
  // Lane start values
  // ---------------------------------------------------------------------------
  // Lane j starts at sample j N/5 with phase j (N/5) F. N/5 = 125 N1 and the
  // block starts at slot 625 N1, both formed by shifts and adds.
  logic [   PHASE_W-1:0]                 frequency;
  logic [SLOT_625_W-1:0]                 slot_low;
  logic [SLOT_625_W-1:0]                 slot_high;
  logic [   PHASE_W-1:0]                 freq_part;
  logic [   PHASE_W-1:0]                 freq_once;
  logic [SLOT_625_W-1:0]                 slot_625;
  logic [   PHASE_W-1:0]                 step;
  logic [   PHASE_W-1:0]                 step_3;
  logic [   PHASE_W-1:0]                 step_once;
  logic [     LANES-1:0][POSITION_W-1:0] position;
  logic [     LANES-1:0][   PHASE_W-1:0] start_phase;
  logic [     LANES-1:0][   COUNT_W-1:0] data_words;

  always_ff @(posedge clk) begin
    frequency <= centre_freq + (offset ? PHASE_W'(OFFSET_FREQ) : -PHASE_W'(OFFSET_FREQ));
    slot_low  <= (SLOT_625_W'(slot) << 9) + (SLOT_625_W'(slot) << 6);
    slot_high <= (SLOT_625_W'(slot) << 5) + (SLOT_625_W'(slot) << 4) + SLOT_625_W'(slot);

    freq_part <= (frequency << 7) - (frequency << 2);
    freq_once <= frequency;
    slot_625  <= slot_low + slot_high;

    step      <= (freq_part + freq_once) << N1_SHIFT;
    for (int j = 0; j < LANES; j++) begin
      position[j] <= (POSITION_W'(slot_625) << N1_SHIFT) + POSITION_W'(j * BEATS);
    end

    step_3    <= (step << 1) + step;
    step_once <= step;
    for (int j = 0; j < LANES; j++) begin
      data_words[j] <= COUNT_W'((32'(position[j][WORD_SHIFT-1:0]) + (BEATS - 1)) >> WORD_SHIFT)
          + 1'b1;
    end

    start_phase[0] <= ROUND_HALF;
    start_phase[1] <= step_once + ROUND_HALF;
    start_phase[2] <= (step_once << 1) + ROUND_HALF;
    start_phase[3] <= step_3 + ROUND_HALF;
    start_phase[4] <= (step_once << 2) + ROUND_HALF;
  end

  // ---------------------------------------------------------------------------
  // Word fetch
  // ---------------------------------------------------------------------------
  logic [LANES-1:0][SNAP_ADDR_W-1:0] start_word;
  logic [LANES-1:0][    COUNT_W-1:0] word_count;
  logic [LANES-1:0]                  pop;
  logic [LANES-1:0]                  head_valid;
  logic [LANES-1:0][ AXI_DATA_W-1:0] head_word;

  for (genvar j = 0; j < LANES; j++) begin : gen_start
    localparam int CODE_FIRST = code_chip(code_start(j)) >> 6;
    assign start_word[j] = code_mode ? SNAP_ADDR_W'(CODE_FIRST) :
        SNAP_ADDR_W'(position[j] >> WORD_SHIFT);
    assign word_count[j] = code_mode ? COUNT_W'(code_words(j)) : data_words[j];
  end

  aq_replica_fetch #(
      .WIDEBAND(WIDEBAND),
      .COUNT_W (COUNT_W)
  ) u_fetch (
      .clk        (clk),
      .rst_n      (rst_n),
      .init       (init),
      .code_mode  (code_mode),
      .chip_buffer(chip_buffer),
      .start_word (start_word),
      .word_count (word_count),
      .pop        (pop),
      .head_valid (head_valid),
      .head_word  (head_word),
      .snap       (snap),
      .chip_wr    (chip_wr)
  );

  // ---------------------------------------------------------------------------
  // Beats
  // ---------------------------------------------------------------------------
  // A beat leaves when every lane holds its word. The last beat also drops
  // the words still held, so the FIFOs are empty for the next command.
  logic               issuing;
  logic [INDEX_W-1:0] beat;
  logic               fire;
  logic               last_fire;
  logic [  LANES-1:0] code_done;
  logic [  LANES-1:0] data_done;

  assign fire      = issuing && (head_valid == '1);
  assign last_fire = fire && (beat == INDEX_W'(BEATS - 1));

  for (genvar j = 0; j < LANES; j++) begin : gen_pop
    assign pop[j] = fire && (last_fire || (code_mode ? code_done[j] : data_done[j]));
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      issuing <= 1'b0;
      beat    <= '0;
    end else begin
      if (init) begin
        issuing <= 1'b1;
        beat    <= '0;
      end else if (fire) begin
        issuing <= !last_fire;
        beat    <= beat + 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Lanes
  // ---------------------------------------------------------------------------
  logic [LANES-1:0]             chip;
  logic [LANES-1:0][DATA_W-1:0] data_re;
  logic [LANES-1:0][DATA_W-1:0] data_im;

  for (genvar j = 0; j < LANES; j++) begin : gen_lanes
    localparam longint CODE_START = code_start(j);

    aq_replica_code #(
        .WIDEBAND      (WIDEBAND),
        .START_CHIP    (code_chip(CODE_START)),
        .START_FRACTION((PHASE_W + 1)'(CODE_START & (PHASE_ONE - 1))),
        .CODE_RATE     ((PHASE_W + 1)'(CODE_RATE))
    ) u_code (
        .clk      (clk),
        .rst_n    (rst_n),
        .init     (init && code_mode),
        .advance  (fire && code_mode),
        .head_word(head_word[j]),
        .word_done(code_done[j]),
        .chip     (chip[j])
    );

    aq_replica_carrier #(
        .WIDEBAND(WIDEBAND)
    ) u_carrier (
        .clk         (clk),
        .rst_n       (rst_n),
        .init        (init && !code_mode),
        .start_phase (start_phase[j]),
        .start_sample(position[j][WORD_SHIFT-1:0]),
        .frequency   (frequency),
        .advance     (fire && !code_mode),
        .head_word   (head_word[j]),
        .word_done   (data_done[j]),
        .out_re      (data_re[j]),
        .out_im      (data_im[j])
    );
  end

  // ---------------------------------------------------------------------------
  // Output pipeline
  // ---------------------------------------------------------------------------
  // Carrier lanes take five clocks from the advance, so beat, index and chips
  // are delayed to match and all lanes leave through one output register.
  localparam int DELAY = 5;

  logic [DELAY-1:0]              valid_line;
  logic [DELAY-1:0][INDEX_W-1:0] index_line;
  logic [DELAY-1:1][  LANES-1:0] chip_line;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_line <= '0;
      lane.valid <= 1'b0;
    end else begin
      valid_line <= {valid_line[DELAY-2:0], fire};
      lane.valid <= valid_line[DELAY-1];
    end
  end

  always_ff @(posedge clk) begin
    index_line <= {index_line[DELAY-2:0], beat};
    chip_line  <= {chip_line[DELAY-2:1], chip};
    lane.index <= index_line[DELAY-1];
    for (int j = 0; j < LANES; j++) begin
      if (code_mode) begin
        lane.re[j] <= chip_line[DELAY-1][j] ? -CHIP_PLUS : CHIP_PLUS;
        lane.im[j] <= '0;
      end else begin
        lane.re[j] <= data_re[j];
        lane.im[j] <= data_im[j];
      end
    end
  end

endmodule
