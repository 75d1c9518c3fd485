// =============================================================================
// aq_spectrum_store.sv  Spectrum slots, code spectrum and correlation reads
// =============================================================================

module aq_spectrum_store
  import aq_pkg::*;
#(
    parameter bit WIDEBAND  = 1'b0,
    parameter int R5_DIGITS = R5_DIGITS_FULL
) (
    input logic                   clk,
    input logic                   rst_n,
          aq_store_cmd_if.store   cmd,
          aq_xform_ctl_if.monitor xf,
          aq_lane_if.sink         wr_lane,
          aq_lane_if.source       rd_lane
);

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------
  localparam int POINTS = points_of(n1_of(WIDEBAND), R5_DIGITS);
  localparam int BEATS = POINTS / LANES;
  localparam int INDEX_W = $clog2(BEATS);
  localparam int SLOTS = slots_of(WIDEBAND);
  localparam int SLOT_BITS = $clog2(SLOTS);
  localparam int SLOT_ADDR_W = SLOT_BITS + INDEX_W;
  localparam int SLOT_DEPTH = SLOTS << INDEX_W;
  localparam int WORD_W = 2 * SPEC_W;
  localparam int COUNT_W = $clog2(BEATS + 1);
  localparam int ROTATE_W = 3;
  localparam int TOP_W = $clog2(SPEC_W);
  localparam int AMOUNT_W = TOP_W + 1;
  localparam int WIDE_EXP_W = EXP_W + 2;
  localparam int MAX_BIN_SHIFT = 10;
  localparam int SHIFTS = 2 * MAX_BIN_SHIFT + 1;
  localparam int SCAN_STEPS = BEATS + 2 * MAX_BIN_SHIFT;
  localparam int STEP_W = $clog2(SCAN_STEPS);

  // Stored values are the working values over 2^NARROW_SHIFT
  localparam int NARROW_SHIFT = DATA_W - SPEC_W;

  // A stored component below 2^(t + 1) has its top bit at t. When the tops
  // of a pair of bins add up to at most a, each part of conj(x) c stays below
  // 2^(a + 3), so the product is taken over 2^(a - PRODUCT_BIAS) to land
  // below 2^(DATA_W - 1).
  localparam int PRODUCT_BIAS = DATA_W - 4;

  // The product is below 2^19, and a radix-5 pass grows it by less than 8
  localparam logic signed [SHIFT_W-1:0] FIRST_PASS_SHIFT = SHIFT_W'(3);

  // Beats leave 7 clocks after they are issued: bank port registers, RAM,
  // bank rotation, the two multiplier stages, shift and round.
  localparam int READ_STAGES = 7;

  // A scan step reaches the running maximum 8 clocks after it is issued
  localparam int SCAN_STAGES = 8;

  localparam logic signed [WIDE_EXP_W-1:0] EXP_HIGH = WIDE_EXP_W'((1 << (EXP_W - 1)) - 1);
  localparam logic signed [WIDE_EXP_W-1:0] EXP_LOW = -WIDE_EXP_W'(1 << (EXP_W - 1));

  // ---------------------------------------------------------------------------
  // Write arming
  // ---------------------------------------------------------------------------
  logic               write_armed;
  logic               write_pending;
  logic               write_code;
  logic [ SLOT_W-1:0] write_slot;
  logic [COUNT_W-1:0] write_count;
  logic               write_beat;
  logic               write_done;
  logic               clip_sticky;

  assign write_beat = write_armed && wr_lane.valid;
  assign write_done = xf.done && write_pending && !write_armed;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_armed   <= 1'b0;
      write_pending <= 1'b0;
      write_count   <= '0;
    end else if (cmd.arm) begin
      write_armed   <= 1'b1;
      write_pending <= 1'b1;
      write_count   <= '0;
    end else begin
      if (write_beat) begin
        write_armed <= write_count != COUNT_W'(BEATS - 1);
        write_count <= write_count + 1'b1;
      end
      if (write_done) write_pending <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (cmd.arm) begin
      write_code <= cmd.arm_code;
      write_slot <= cmd.arm_slot;
    end
  end

  // ---------------------------------------------------------------------------
  // Write rounding
  // ---------------------------------------------------------------------------
  logic [LANES-1:0][WORD_W-1:0] narrow_word;
  logic [LANES-1:0][       1:0] narrow_clip;

  for (genvar lane = 0; lane < LANES; lane++) begin : gen_narrow
    aq_store_narrow u_narrow_re (
        .value  (wr_lane.re[lane]),
        .narrow (narrow_word[lane][WORD_W-1:SPEC_W]),
        .clipped(narrow_clip[lane][0])
    );

    aq_store_narrow u_narrow_im (
        .value  (wr_lane.im[lane]),
        .narrow (narrow_word[lane][SPEC_W-1:0]),
        .clipped(narrow_clip[lane][1])
    );
  end

  logic [LANES-1:0][WORD_W-1:0] write_word;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      clip_sticky <= 1'b0;
    end else if (cmd.arm) begin
      clip_sticky <= 1'b0;
    end else if (write_beat && |narrow_clip) begin
      clip_sticky <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    write_word <= narrow_word;
  end

  // ---------------------------------------------------------------------------
  // Exponents and saturation
  // ---------------------------------------------------------------------------
  logic signed [     EXP_W-1:0] slot_exp    [SLOTS];
  logic        [     SLOTS-1:0] slot_sat;
  logic signed [     EXP_W-1:0] code_exp;
  logic                         code_sat;
  logic signed [WIDE_EXP_W-1:0] stored_exp;
  logic                         stored_over;
  logic                         stored_sat;

  assign stored_exp  = WIDE_EXP_W'(xf.out_exp) + WIDE_EXP_W'(NARROW_SHIFT);
  assign stored_over = stored_exp > EXP_HIGH;
  assign stored_sat  = xf.done_sat || clip_sticky || stored_over;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int slot = 0; slot < SLOTS; slot++) slot_exp[slot] <= '0;
      slot_sat <= '0;
      code_exp <= '0;
      code_sat <= 1'b0;
    end else if (write_done) begin
      if (write_code) begin
        code_exp <= stored_over ? EXP_W'(EXP_HIGH) : EXP_W'(stored_exp);
        code_sat <= stored_sat;
      end else begin
        for (int slot = 0; slot < SLOTS; slot++) begin
          if (write_slot == SLOT_W'(slot)) begin
            slot_exp[slot] <= stored_over ? EXP_W'(EXP_HIGH) : EXP_W'(stored_exp);
            slot_sat[slot] <= stored_sat;
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Scan scheduling
  // ---------------------------------------------------------------------------
  // The scaling of a correlation read comes from the pair tops of its slot,
  // which a scan of the slot against the code spectrum finds. A written slot
  // is scanned at once, and every written slot again after a new code
  // spectrum. The store is not ready while scans are due.
  logic [ SLOTS-1:0] slot_written;
  logic [ SLOTS-1:0] scan_pending;
  logic              scan_busy;
  logic              scan_start;
  logic [SLOT_W-1:0] scan_next;
  logic [SLOT_W-1:0] scan_slot;
  logic              scan_store;

  always_comb begin
    scan_next = '0;
    for (int slot = SLOTS - 1; slot >= 0; slot--) begin
      if (scan_pending[slot]) scan_next = SLOT_W'(slot);
    end
  end

  assign scan_start = !scan_busy && |scan_pending;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_written <= '0;
      scan_pending <= '0;
      scan_busy    <= 1'b0;
    end else begin
      if (write_done && write_code) begin
        scan_pending <= slot_written;
      end else if (write_done) begin
        for (int slot = 0; slot < SLOTS; slot++) begin
          if (write_slot == SLOT_W'(slot)) begin
            slot_written[slot] <= 1'b1;
            scan_pending[slot] <= 1'b1;
          end
        end
      end else if (scan_start) begin
        for (int slot = 0; slot < SLOTS; slot++) begin
          if (scan_next == SLOT_W'(slot)) scan_pending[slot] <= 1'b0;
        end
      end

      if (scan_start) scan_busy <= 1'b1;
      else if (scan_store) scan_busy <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (scan_start) scan_slot <= scan_next;
  end

  // ---------------------------------------------------------------------------
  // Read source settings
  // ---------------------------------------------------------------------------
  // Every slot keeps its settings for each of the 21 shifts, written when the
  // slot is scanned, so the settings are a table read from the read fields.
  logic        [AMOUNT_W-1:0] pair_amount   [ SLOTS] [SHIFTS];
  logic signed [   EXP_W-1:0] pair_exp      [ SLOTS] [SHIFTS];
  logic        [  SHIFTS-1:0] pair_sat      [ SLOTS];
  logic        [AMOUNT_W-1:0] slot_amounts  [SHIFTS];
  logic signed [   EXP_W-1:0] slot_exps     [SHIFTS];
  logic        [  SHIFTS-1:0] slot_sats;
  logic        [AMOUNT_W-1:0] source_amount;
  logic signed [   EXP_W-1:0] source_exp;
  logic                       source_sat;

  // The tables are indexed directly, so they map to balanced multiplexers,
  // and the shift indexes a 32-entry view by its own bits. The bits are cast
  // to unsigned, because a negative signed index falls outside the view.
  localparam int VIEW = 1 << BIN_SHIFT_W;

  logic                               slot_in_range;
  logic [SLOT_BITS-1:0]               slot_index;
  logic [     VIEW-1:0][AMOUNT_W-1:0] amount_view;
  logic [     VIEW-1:0][   EXP_W-1:0] exp_view;
  logic [     VIEW-1:0]               sat_view;

  assign slot_in_range = int'(cmd.read_slot) < SLOTS;
  assign slot_index    = SLOT_BITS'(cmd.read_slot);
  assign slot_amounts  = pair_amount[slot_index];
  assign slot_exps     = pair_exp[slot_index];
  assign slot_sats     = pair_sat[slot_index];

  always_comb begin
    amount_view = '0;
    exp_view    = '0;
    sat_view    = '0;
    for (int shift = 0; shift < SHIFTS; shift++) begin
      amount_view[unsigned'(BIN_SHIFT_W'(shift-MAX_BIN_SHIFT))] = slot_amounts[shift];
      exp_view[unsigned'(BIN_SHIFT_W'(shift-MAX_BIN_SHIFT))]    = slot_exps[shift];
      sat_view[unsigned'(BIN_SHIFT_W'(shift-MAX_BIN_SHIFT))]    = slot_sats[shift];
    end
  end

  assign source_amount = amount_view[unsigned'(cmd.read_shift)];
  assign source_exp    = slot_in_range ? exp_view[unsigned'(cmd.read_shift)] : '0;
  assign source_sat    = !slot_in_range || sat_view[unsigned'(cmd.read_shift)];

  assign cmd.src_shift = FIRST_PASS_SHIFT;
  assign cmd.src_exp   = source_exp;
  assign cmd.read_sat  = source_sat;

  // ---------------------------------------------------------------------------
  // Read and scan sequence
  // ---------------------------------------------------------------------------
  // X[(m + k) mod N] of lane j sits at address (m0 + k) mod N/5 of bank
  // j + rotate, rotate being -1, 0 or +1 (mod 5) depending on the wrap. Beat
  // 0 of a read is issued from the command fields in the start cycle, and
  // the counters then hold the beat to issue next. A scan walks the slot
  // from k = -10 for N/5 + 20 steps and the code spectrum 20 steps behind.
  localparam logic [INDEX_W-1:0] INDEX_LAST = INDEX_W'(BEATS - 1);
  localparam logic [ROTATE_W-1:0] ROTATE_LAST = ROTATE_W'(LANES - 1);
  localparam logic [STEP_W-1:0] STEP_LAST = STEP_W'(SCAN_STEPS - 1);
  localparam logic [STEP_W-1:0] STEP_CODE = STEP_W'(2 * MAX_BIN_SHIFT - 1);

  logic [ INDEX_W-1:0] first_index;
  logic [ROTATE_W-1:0] first_rotate;
  logic [ INDEX_W-1:0] second_index;
  logic [ROTATE_W-1:0] second_rotate;

  always_comb begin
    if (cmd.read_shift < 0) begin
      first_index  = INDEX_W'(BEATS + int'(cmd.read_shift));
      first_rotate = ROTATE_LAST;
    end else begin
      first_index  = INDEX_W'(cmd.read_shift);
      first_rotate = '0;
    end
    if (cmd.read_shift < -1) begin
      second_index  = INDEX_W'(BEATS + 1 + int'(cmd.read_shift));
      second_rotate = ROTATE_LAST;
    end else begin
      second_index  = INDEX_W'(1 + int'(cmd.read_shift));
      second_rotate = '0;
    end
  end

  logic                               read_issue;
  logic                               scan_issue;
  logic                               scan_code;
  logic                               scan_last;
  logic [   STEP_W-1:0]               scan_step;
  logic [  INDEX_W-1:0]               read_index;
  logic [  INDEX_W-1:0]               shifted_index;
  logic [ ROTATE_W-1:0]               rotate;
  logic [SLOT_BITS-1:0]               read_slot_held;
  logic [    LANES-1:0][AMOUNT_W-1:0] read_amount;
  logic [READ_STAGES:1]               read_valid;
  logic                               reading;

  assign scan_last = scan_issue && scan_step == STEP_LAST;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_issue <= 1'b0;
      scan_issue <= 1'b0;
      scan_code  <= 1'b0;
      scan_step  <= '0;
      read_index <= '0;
    end else if (cmd.read_start) begin
      read_issue <= 1'b1;
      read_index <= INDEX_W'(1);
    end else if (scan_start) begin
      scan_issue <= 1'b1;
      scan_code  <= 1'b0;
      scan_step  <= '0;
      read_index <= '0;
    end else if (read_issue) begin
      read_issue <= read_index != INDEX_LAST;
      read_index <= read_index + 1'b1;
    end else if (scan_issue) begin
      scan_issue <= !scan_last;
      scan_step  <= scan_step + 1'b1;
      if (scan_step == STEP_CODE) scan_code <= 1'b1;
      else if (scan_last) scan_code <= 1'b0;
      if (scan_code) read_index <= read_index + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (cmd.read_start) begin
      shifted_index  <= second_index;
      rotate         <= second_rotate;
      read_slot_held <= SLOT_BITS'(cmd.read_slot);
      for (int lane = 0; lane < LANES; lane++) read_amount[lane] <= source_amount;
    end else if (scan_start) begin
      shifted_index  <= INDEX_W'(BEATS - MAX_BIN_SHIFT);
      rotate         <= ROTATE_LAST;
      read_slot_held <= SLOT_BITS'(scan_next);
    end else if (read_issue || scan_issue) begin
      if (shifted_index == INDEX_LAST) begin
        shifted_index <= '0;
        rotate        <= (rotate == ROTATE_LAST) ? '0 : rotate + 1'b1;
      end else begin
        shifted_index <= shifted_index + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_valid <= '0;
    end else begin
      read_valid <= {read_valid[READ_STAGES-1:1], cmd.read_start || read_issue};
    end
  end

  assign reading = read_issue || |read_valid;

  // ---------------------------------------------------------------------------
  // Bank ports
  // ---------------------------------------------------------------------------
  // Every bank pin is driven from its own registers, and the address selects
  // are copied per bank to keep their fanout low. The selects only change
  // between commands: writes from arm to done, reads and scans while issuing.
  logic [LANES-1:0] slot_write_select;
  logic [LANES-1:0] code_write_select;
  logic [LANES-1:0] slot_read_select;
  logic [LANES-1:0] code_read_select;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_write_select <= '0;
      code_write_select <= '0;
      slot_read_select  <= '0;
      code_read_select  <= '0;
    end else begin
      if (cmd.arm) begin
        slot_write_select <= '1;
        code_write_select <= '1;
      end else if (write_done) begin
        slot_write_select <= '0;
        code_write_select <= '0;
      end
      if (cmd.read_start || scan_start) begin
        slot_read_select <= '1;
        code_read_select <= '1;
      end else if ((read_issue && read_index == INDEX_LAST) || scan_last) begin
        slot_read_select <= '0;
        code_read_select <= '0;
      end
    end
  end

  logic                              code_read;
  logic [LANES-1:0]                  slot_enable;
  logic [LANES-1:0]                  slot_write_enable;
  logic [LANES-1:0][SLOT_ADDR_W-1:0] slot_address;
  logic [LANES-1:0]                  code_enable;
  logic [LANES-1:0]                  code_write_enable;
  logic [LANES-1:0][    INDEX_W-1:0] code_address;

  assign code_read = cmd.read_start || read_issue || (scan_issue && scan_code);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_enable       <= '0;
      slot_write_enable <= '0;
      code_enable       <= '0;
      code_write_enable <= '0;
    end else begin
      for (int bank = 0; bank < LANES; bank++) begin
        slot_enable[bank] <= (write_beat && !write_code) || cmd.read_start || read_issue ||
            scan_issue;
        slot_write_enable[bank] <= write_beat && !write_code;
        code_enable[bank] <= (write_beat && write_code) || code_read;
        code_write_enable[bank] <= write_beat && write_code;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int bank = 0; bank < LANES; bank++) begin
      if (slot_write_select[bank]) begin
        slot_address[bank] <= {write_slot[SLOT_BITS-1:0], wr_lane.index};
      end else if (slot_read_select[bank]) begin
        slot_address[bank] <= {read_slot_held, shifted_index};
      end else begin
        slot_address[bank] <= {SLOT_BITS'(cmd.read_slot), first_index};
      end

      if (code_write_select[bank]) begin
        code_address[bank] <= wr_lane.index;
      end else if (code_read_select[bank]) begin
        code_address[bank] <= read_index;
      end else begin
        code_address[bank] <= '0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Banks
  // ---------------------------------------------------------------------------
  logic [LANES-1:0][WORD_W-1:0] slot_data;
  logic [LANES-1:0][WORD_W-1:0] code_data;

  for (genvar bank = 0; bank < LANES; bank++) begin : gen_bank
    aq_ram_sp #(
        .DEPTH(SLOT_DEPTH),
        .WIDTH(WORD_W)
    ) u_slot_bank (
        .clk    (clk),
        .en     (slot_enable[bank]),
        .we     (slot_write_enable[bank]),
        .addr   (slot_address[bank]),
        .wr_data(write_word[bank]),
        .rd_data(slot_data[bank])
    );

    aq_ram_sp #(
        .DEPTH(BEATS),
        .WIDTH(WORD_W)
    ) u_code_bank (
        .clk    (clk),
        .en     (code_enable[bank]),
        .we     (code_write_enable[bank]),
        .addr   (code_address[bank]),
        .wr_data(write_word[bank]),
        .rd_data(code_data[bank])
    );
  end

  // ---------------------------------------------------------------------------
  // Bank rotation
  // ---------------------------------------------------------------------------
  // The bank of each lane is registered on its way to the RAM output
  logic [ROTATE_W-1:0]               rotate_issued;
  logic [   LANES-1:0][ROTATE_W-1:0] lane_bank;
  logic [   LANES-1:0][ROTATE_W-1:0] bank_of_lane;
  logic [ INDEX_W-1:0]               index_pipe    [1:READ_STAGES];
  logic [   LANES-1:0][  WORD_W-1:0] x_word;
  logic [   LANES-1:0][  WORD_W-1:0] c_word;

  always_ff @(posedge clk) begin
    rotate_issued <= (read_issue || scan_issue) ? rotate : first_rotate;
    index_pipe[1] <= read_issue ? read_index : '0;
    for (int stage = 2; stage <= READ_STAGES; stage++) index_pipe[stage] <= index_pipe[stage-1];
  end

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      logic [ROTATE_W:0] bank_sum;
      bank_sum = (ROTATE_W + 1)'(lane) + (ROTATE_W + 1)'(rotate_issued);
      if (bank_sum >= (ROTATE_W + 1)'(LANES)) bank_sum = bank_sum - (ROTATE_W + 1)'(LANES);
      lane_bank[lane] = ROTATE_W'(bank_sum);
    end
  end

  always_ff @(posedge clk) begin
    bank_of_lane <= lane_bank;
  end

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      x_word[lane] <= slot_data[bank_of_lane[lane]];
      c_word[lane] <= code_data[lane];
    end
  end

  // ---------------------------------------------------------------------------
  // Scan pairing
  // ---------------------------------------------------------------------------
  // Each lane keeps the tops of the last 21 slot bins. When the code bin m
  // arrives, entry 10 - k of the window holds the slot bin m + k, and the
  // sum of the two tops bounds the product of that pair for shift k.
  function automatic logic [SPEC_W-1:0] magnitude_of(input logic [SPEC_W-1:0] value);
    return value[SPEC_W-1] ? -value : value;
  endfunction

  function automatic logic [TOP_W-1:0] top_of(input logic [SPEC_W-1:0] bits);
    logic [TOP_W-1:0] top;
    top = '0;
    for (int bit_index = 1; bit_index < SPEC_W; bit_index++) begin
      if (bits[bit_index]) top = TOP_W'(bit_index);
    end
    return top;
  endfunction

  logic [SCAN_STAGES:1]                             scan_pair_valid;
  logic [SCAN_STAGES:1]                             scan_last_pipe;
  logic [    LANES-1:0][  SPEC_W-1:0]               x_bits;
  logic [    LANES-1:0][  SPEC_W-1:0]               c_bits;
  logic [    LANES-1:0][   TOP_W-1:0]               c_top;
  logic [    LANES-1:0][  SHIFTS-1:0][   TOP_W-1:0] x_window;
  logic [    LANES-1:0][  SHIFTS-1:0][AMOUNT_W-1:0] pair_sum;
  logic [   SHIFTS-1:0][AMOUNT_W-1:0]               beat_pair;
  logic [   SHIFTS-1:0][AMOUNT_W-1:0]               lane_pair;
  logic [   SHIFTS-1:0][AMOUNT_W-1:0]               scan_pair;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      scan_pair_valid <= '0;
      scan_last_pipe  <= '0;
    end else begin
      scan_pair_valid <= {scan_pair_valid[SCAN_STAGES-1:1], scan_issue && scan_code};
      scan_last_pipe  <= {scan_last_pipe[SCAN_STAGES-1:1], scan_last};
    end
  end

  assign scan_store = scan_last_pipe[SCAN_STAGES];

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      x_bits[lane] <= magnitude_of(
          x_word[lane][WORD_W-1:SPEC_W]
      ) | magnitude_of(
          x_word[lane][SPEC_W-1:0]
      );
      c_bits[lane] <= magnitude_of(
          c_word[lane][WORD_W-1:SPEC_W]
      ) | magnitude_of(
          c_word[lane][SPEC_W-1:0]
      );
    end
  end

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      c_top[lane]    <= top_of(c_bits[lane]);
      x_window[lane] <= {x_window[lane][SHIFTS-2:0], top_of(x_bits[lane])};
    end
  end

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      for (int shift = 0; shift < SHIFTS; shift++) begin
        pair_sum[lane][shift] <= AMOUNT_W'(c_top[lane]) + AMOUNT_W'(x_window[lane][SHIFTS-1-shift]);
      end
    end
  end

  always_comb begin
    for (int shift = 0; shift < SHIFTS; shift++) begin
      beat_pair[shift] = pair_sum[0][shift];
      for (int lane = 1; lane < LANES; lane++) begin
        if (pair_sum[lane][shift] > beat_pair[shift]) beat_pair[shift] = pair_sum[lane][shift];
      end
    end
  end

  always_ff @(posedge clk) begin
    lane_pair <= beat_pair;
  end

  always_ff @(posedge clk) begin
    if (scan_start) begin
      scan_pair <= '0;
    end else if (scan_pair_valid[SCAN_STAGES-1]) begin
      for (int shift = 0; shift < SHIFTS; shift++) begin
        if (lane_pair[shift] > scan_pair[shift]) scan_pair[shift] <= lane_pair[shift];
      end
    end
  end

  // Settings of the scanned slot
  logic signed [WIDE_EXP_W-1:0] scan_base;
  logic                         scan_base_sat;

  always_ff @(posedge clk) begin
    if (scan_issue && scan_step == '0) begin
      scan_base <= WIDE_EXP_W'(slot_exp[SLOT_BITS'(scan_slot)]) + WIDE_EXP_W'(code_exp) -
          WIDE_EXP_W'(PRODUCT_BIAS);
      scan_base_sat <= slot_sat[SLOT_BITS'(scan_slot)] || code_sat;
    end
  end

  logic signed [SHIFTS-1:0][WIDE_EXP_W-1:0] scan_exp;
  logic        [SHIFTS-1:0]                 scan_over;

  always_comb begin
    for (int shift = 0; shift < SHIFTS; shift++) begin
      scan_exp[shift]  = scan_base + WIDE_EXP_W'(scan_pair[shift]);
      scan_over[shift] = $signed(scan_exp[shift]) > EXP_HIGH || $signed(scan_exp[shift]) < EXP_LOW;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int slot = 0; slot < SLOTS; slot++) begin
        for (int shift = 0; shift < SHIFTS; shift++) begin
          pair_amount[slot][shift] <= '0;
          pair_exp[slot][shift]    <= '0;
        end
        pair_sat[slot] <= '0;
      end
    end else if (scan_store) begin
      for (int slot = 0; slot < SLOTS; slot++) begin
        if (scan_slot == SLOT_W'(slot)) begin
          for (int shift = 0; shift < SHIFTS; shift++) begin
            pair_amount[slot][shift] <= scan_pair[shift];
            pair_exp[slot][shift] <= $signed(
                scan_exp[shift]
            ) > EXP_HIGH ? EXP_W'(EXP_HIGH) : $signed(
                scan_exp[shift]
            ) < EXP_LOW ? EXP_W'(EXP_LOW) : EXP_W'(scan_exp[shift]);
            pair_sat[slot][shift] <= scan_base_sat || scan_over[shift];
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Conjugate products
  // ---------------------------------------------------------------------------
  logic [LANES-1:0][DATA_W-1:0] product_re;
  logic [LANES-1:0][DATA_W-1:0] product_im;

  // The overflow flags can never rise and are read by the bound checker alone
  /* verilator lint_off UNUSEDSIGNAL */
  logic [LANES-1:0]             product_overflow;
  /* verilator lint_on UNUSEDSIGNAL */

  for (genvar lane = 0; lane < LANES; lane++) begin : gen_product
    aq_store_cmul #(
        .LEFT_MAX(PRODUCT_BIAS),
        .AMOUNT_W(AMOUNT_W)
    ) u_cmul (
        .clk     (clk),
        .x_re    (x_word[lane][WORD_W-1:SPEC_W]),
        .x_im    (x_word[lane][SPEC_W-1:0]),
        .c_re    (c_word[lane][WORD_W-1:SPEC_W]),
        .c_im    (c_word[lane][SPEC_W-1:0]),
        .amount  (read_amount[lane]),
        .y_re    (product_re[lane]),
        .y_im    (product_im[lane]),
        .overflow(product_overflow[lane])
    );
  end

  assign rd_lane.valid = read_valid[READ_STAGES];
  assign rd_lane.index = index_pipe[READ_STAGES];
  assign rd_lane.re = product_re;
  assign rd_lane.im = product_im;

  // ---------------------------------------------------------------------------
  // Ready
  // ---------------------------------------------------------------------------
  assign cmd.ready = !write_pending && !reading && !scan_busy && !(|scan_pending);

endmodule
