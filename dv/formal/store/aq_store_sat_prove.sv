// =============================================================================
// aq_store_sat_prove.sv  Saturation bit proof of the spectrum store
// =============================================================================

module aq_store_sat_prove
  import aq_pkg::*;
#(
    parameter  bit WIDEBAND    = 1'b0,
    parameter  int R5_DIGITS   = 2,
    localparam int POINTS      = points_of(n1_of(WIDEBAND), R5_DIGITS),
    localparam int BEATS       = POINTS / LANES,
    localparam int SLOTS       = slots_of(WIDEBAND),
    localparam int COUNT_W     = $clog2(BEATS + 1),
    localparam int STEP_W      = $clog2(BEATS + 20),
    localparam int SCAN_STAGES = 8,
    localparam int SHIFTS      = 21,
    localparam int WIDE_EXP_W  = EXP_W + 2
) (
    input logic clk,
    input logic rst_n,

    // ports
    input logic                                      arm,
    input logic                                      arm_code,
    input logic        [     SLOT_W-1:0]             arm_slot,
    input logic                                      read_start,
    input logic        [     SLOT_W-1:0]             read_slot,
    input logic signed [BIN_SHIFT_W-1:0]             read_shift,
    input logic                                      ready,
    input logic                                      read_sat,
    input logic                                      done,
    input logic                                      done_sat,
    input logic signed [      EXP_W-1:0]             out_exp,
    input logic                                      wr_valid,
    input logic        [      LANES-1:0][DATA_W-1:0] wr_re,
    input logic        [      LANES-1:0][DATA_W-1:0] wr_im,

    // internal
    input logic                         write_armed,
    input logic                         write_pending,
    input logic                         write_code,
    input logic        [    SLOT_W-1:0] write_slot,
    input logic        [   COUNT_W-1:0] write_count,
    input logic                         clip_sticky,
    input logic signed [     EXP_W-1:0] slot_exp      [SLOTS],
    input logic        [     SLOTS-1:0] slot_sat,
    input logic signed [     EXP_W-1:0] code_exp,
    input logic                         code_sat,
    input logic        [     SLOTS-1:0] slot_written,
    input logic        [     SLOTS-1:0] scan_pending,
    input logic                         scan_busy,
    input logic        [    SLOT_W-1:0] scan_slot,
    input logic                         scan_issue,
    input logic        [    STEP_W-1:0] scan_step,
    input logic        [ SCAN_STAGES:1] scan_last_pipe,
    input logic signed [WIDE_EXP_W-1:0] scan_base,
    input logic                         scan_base_sat,
    input logic        [    SHIFTS-1:0] pair_sat      [SLOTS]
);

  // ---------------------------------------------------------------------------
  // Limits
  // ---------------------------------------------------------------------------
  localparam int MAX_BIN_SHIFT = 10;
  localparam int CLIP_FROM = (((1 << (SPEC_W - 1)) - 1) << (DATA_W - SPEC_W)) +
      (1 << (DATA_W - SPEC_W - 1));
  localparam int EXP_MAX = (1 << (EXP_W - 1)) - 1;
  localparam int STORED_EXP_OFFSET = 4;
  localparam int SOURCE_EXP_OFFSET = 16;

  // Transform exponents are kept to -40 .. 40, so no exponent leaves its
  // range and the saturation bits alone decide read_sat.
  localparam int OUT_EXP_LOW = -40;
  localparam int OUT_EXP_HIGH = 40;
  localparam int STORED_LOW = OUT_EXP_LOW + STORED_EXP_OFFSET;
  localparam int STORED_HIGH = OUT_EXP_HIGH + STORED_EXP_OFFSET;
  localparam int BASE_LOW = 2 * STORED_LOW - SOURCE_EXP_OFFSET;
  localparam int BASE_HIGH = 2 * STORED_HIGH - SOURCE_EXP_OFFSET;

  // ---------------------------------------------------------------------------
  // Model
  // ---------------------------------------------------------------------------
  logic               model_armed;
  logic               model_pending;
  logic               model_code;
  logic [ SLOT_W-1:0] model_slot;
  logic [COUNT_W-1:0] model_count;
  logic               model_clip;
  logic [  SLOTS-1:0] model_sat;
  logic [  SLOTS-1:0] model_written;
  logic               model_code_sat;
  logic               model_beat;
  logic               model_done;
  logic               model_done_sat;
  logic               beat_clips;

  assign model_beat = model_armed && wr_valid;
  assign model_done = done && model_pending && !model_armed;
  assign model_done_sat = done_sat || model_clip || int'(out_exp) + STORED_EXP_OFFSET > EXP_MAX;

  always_comb begin
    beat_clips = 1'b0;
    for (int lane = 0; lane < LANES; lane++) begin
      if (int'($signed(wr_re[lane])) >= CLIP_FROM) beat_clips = 1'b1;
      if (int'($signed(wr_im[lane])) >= CLIP_FROM) beat_clips = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      model_armed    <= 1'b0;
      model_pending  <= 1'b0;
      model_count    <= '0;
      model_clip     <= 1'b0;
      model_sat      <= '0;
      model_written  <= '0;
      model_code_sat <= 1'b0;
    end else if (arm) begin
      model_armed   <= 1'b1;
      model_pending <= 1'b1;
      model_code    <= arm_code;
      model_slot    <= arm_slot;
      model_count   <= '0;
      model_clip    <= 1'b0;
    end else begin
      if (model_beat) begin
        model_count <= model_count + 1'b1;
        if (int'(model_count) == BEATS - 1) model_armed <= 1'b0;
        if (beat_clips) model_clip <= 1'b1;
      end
      if (model_done) begin
        model_pending <= 1'b0;
        if (model_code) begin
          model_code_sat <= model_done_sat;
        end else begin
          model_sat[model_slot]     <= model_done_sat;
          model_written[model_slot] <= 1'b1;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Environment
  // ---------------------------------------------------------------------------
  always_comb begin
    if (rst_n) begin
      assume (!(arm && read_start));
      if (arm) assume (ready);
      if (read_start) assume (ready);
      if (arm && !arm_code) assume (int'(arm_slot) < SLOTS);
      if (read_start) assume (int'(read_shift) >= -MAX_BIN_SHIFT);
      if (read_start) assume (int'(read_shift) <= MAX_BIN_SHIFT);
      if (done) assume (int'(out_exp) >= OUT_EXP_LOW && int'(out_exp) <= OUT_EXP_HIGH);
    end
  end

  // ---------------------------------------------------------------------------
  // Saturation at every correlation read
  // ---------------------------------------------------------------------------
  always_comb begin
    if (rst_n && read_start) begin
      if (int'(read_slot) >= SLOTS) begin
        assert (read_sat);
      end else if (model_written[read_slot]) begin
        assert (read_sat == (model_sat[read_slot] || model_code_sat));
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Induction helpers
  // ---------------------------------------------------------------------------
  logic scan_latched;

  assign scan_latched = scan_busy && !(scan_issue && scan_step == '0);

  always_comb begin
    if (rst_n) begin
      // Write tracking
      assert (model_armed == write_armed);
      assert (model_pending == write_pending);
      assert (model_count == write_count);
      assert (model_clip == clip_sticky);
      if (model_pending) assert (model_code == write_code);
      if (model_pending && !model_code) assert (model_slot == write_slot);
      if (model_pending && !model_code) assert (int'(model_slot) < SLOTS);
      assert (model_sat == slot_sat);
      assert (model_code_sat == code_sat);
      assert (model_written == slot_written);

      // Scans never meet a write, and only written slots are scanned
      if (write_pending) assert (!scan_busy && scan_pending == '0);
      assert ((scan_pending & ~slot_written) == '0);
      if (scan_busy) assert (int'(scan_slot) < SLOTS);
      if (scan_busy) assert (slot_written[scan_slot]);

      // One scan in flight, stored once
      assert (scan_busy == (scan_issue || scan_last_pipe != '0));
      assert ((scan_last_pipe & (scan_last_pipe - 1'b1)) == '0);
      if (scan_issue) assert (scan_last_pipe == '0);

      // Exponents stay in range
      assert (int'(code_exp) >= STORED_LOW && int'(code_exp) <= STORED_HIGH);
      for (int slot = 0; slot < SLOTS; slot++) begin
        assert (int'(slot_exp[slot]) >= STORED_LOW && int'(slot_exp[slot]) <= STORED_HIGH);
      end
      if (scan_latched) begin
        assert (scan_base_sat == (slot_sat[scan_slot] || code_sat));
        assert (int'(scan_base) >= BASE_LOW && int'(scan_base) <= BASE_HIGH);
      end

      // Settings of every slot that is not due for a scan
      for (int slot = 0; slot < SLOTS; slot++) begin
        if (!slot_written[slot]) begin
          assert (pair_sat[slot] == '0);
        end else if (!scan_pending[slot] && !(scan_busy && int'(scan_slot) == slot)) begin
          assert (pair_sat[slot] == {SHIFTS{slot_sat[slot] || code_sat}});
        end
      end
    end
  end

endmodule

bind aq_spectrum_store aq_store_sat_prove #(
    .WIDEBAND (WIDEBAND),
    .R5_DIGITS(R5_DIGITS)
) u_sat_prove (
    .clk           (clk),
    .rst_n         (rst_n),
    .arm           (cmd.arm),
    .arm_code      (cmd.arm_code),
    .arm_slot      (cmd.arm_slot),
    .read_start    (cmd.read_start),
    .read_slot     (cmd.read_slot),
    .read_shift    (cmd.read_shift),
    .ready         (cmd.ready),
    .read_sat      (cmd.read_sat),
    .done          (xf.done),
    .done_sat      (xf.done_sat),
    .out_exp       (xf.out_exp),
    .wr_valid      (wr_lane.valid),
    .wr_re         (wr_lane.re),
    .wr_im         (wr_lane.im),
    .write_armed   (write_armed),
    .write_pending (write_pending),
    .write_code    (write_code),
    .write_slot    (write_slot),
    .write_count   (write_count),
    .clip_sticky   (clip_sticky),
    .slot_exp      (slot_exp),
    .slot_sat      (slot_sat),
    .code_exp      (code_exp),
    .code_sat      (code_sat),
    .slot_written  (slot_written),
    .scan_pending  (scan_pending),
    .scan_busy     (scan_busy),
    .scan_slot     (scan_slot),
    .scan_issue    (scan_issue),
    .scan_step     (scan_step),
    .scan_last_pipe(scan_last_pipe),
    .scan_base     (scan_base),
    .scan_base_sat (scan_base_sat),
    .pair_sat      (pair_sat)
);
