// =============================================================================
// tb_aq_store_sat_case.sv  Spectrum store saturation bits, one build
// =============================================================================

module tb_aq_store_sat_case
  import aq_pkg::*;
#(
    parameter bit    WIDEBAND  = 1'b0,
    parameter int    R5_DIGITS = 2,
    parameter int    SEED      = 1,
    parameter int    ROUNDS    = 300,
    parameter string NAME      = "nb"
) (
    input  logic clk,
    output logic done,
    output int   errors
);

  // ---------------------------------------------------------------------------
  // Sizes and the specification's constants
  // ---------------------------------------------------------------------------
  localparam int POINTS = points_of(n1_of(WIDEBAND), R5_DIGITS);
  localparam int BEATS = POINTS / LANES;
  localparam int INDEX_W = $clog2(BEATS);
  localparam int SLOTS = slots_of(WIDEBAND);
  localparam int SLOT_NUMBERS = 1 << SLOT_W;
  localparam int MAX_BIN_SHIFT = 10;

  localparam int DROP = DATA_W - SPEC_W;
  localparam int DATA_MIN = -(1 << (DATA_W - 1));
  localparam int SPEC_MAX = (1 << (SPEC_W - 1)) - 1;
  localparam int EXP_MAX = (1 << (EXP_W - 1)) - 1;
  localparam int EXP_MIN = -(1 << (EXP_W - 1));
  localparam int STORED_EXP_OFFSET = 4;
  localparam int SOURCE_EXP_OFFSET = 16;

  // Smallest working value that rounds to 2^15, with the tie going to even
  localparam int CLIP_FROM = (SPEC_MAX << DROP) + (1 << (DROP - 1));

  typedef enum int {
    KIND_CLEAN,
    KIND_CLIP,
    KIND_NEAR,
    KIND_DONE_SAT,
    KIND_EXP_HIGH,
    KIND_EXP_WIDE,
    KINDS
  } kind_e;

  // ---------------------------------------------------------------------------
  // Store
  // ---------------------------------------------------------------------------
  logic rst_n;

  aq_store_cmd_if cmd ();
  aq_xform_ctl_if xf ();
  aq_lane_if #(.INDEX_W(INDEX_W)) wr_lane ();
  aq_lane_if #(.INDEX_W(INDEX_W)) rd_lane ();

  aq_spectrum_store #(
      .WIDEBAND (WIDEBAND),
      .R5_DIGITS(R5_DIGITS)
  ) u_store (
      .clk    (clk),
      .rst_n  (rst_n),
      .cmd    (cmd),
      .xf     (xf),
      .wr_lane(wr_lane),
      .rd_lane(rd_lane)
  );

  // ---------------------------------------------------------------------------
  // Model
  // ---------------------------------------------------------------------------
  int slot_top         [ SLOTS] [POINTS];
  int code_top         [POINTS];
  int slot_exp         [ SLOTS];
  bit slot_sat         [ SLOTS];
  bit slot_clipped     [ SLOTS];
  bit slot_was_sat     [ SLOTS];
  bit slot_written     [ SLOTS];
  int code_exp;
  bit code_sat;
  bit code_written;

  // Read outcomes that the test must reach
  int reads;
  int reads_clipped;
  int reads_cleared;
  int reads_clean;
  int reads_code_sat;
  int reads_exp_range;
  int reads_other_slot;
  int writes_clipped;
  int writes_near;

  // round(v / 16), half to even, and whether it passes 2^15 - 1
  function automatic void narrow(input int value, output int stored, output bit clipped);
    int floor_part;
    int remainder;
    int rounded;
    floor_part = value >>> DROP;
    remainder  = value - (floor_part << DROP);
    rounded    = floor_part;
    if (remainder > (1 << (DROP - 1)) || (remainder == (1 << (DROP - 1)) && floor_part[0])) begin
      rounded = floor_part + 1;
    end
    clipped = rounded > SPEC_MAX;
    stored  = clipped ? SPEC_MAX : rounded;
  endfunction

  function automatic int top_of(input int re, input int im);
    int magnitude;
    int top;
    magnitude = (re < 0 ? -re : re) > (im < 0 ? -im : im) ? (re < 0 ? -re : re) :
        (im < 0 ? -im : im);
    top = 0;
    for (int bit_index = 1; bit_index < SPEC_W; bit_index++) begin
      if (magnitude >= (1 << bit_index)) top = bit_index;
    end
    return top;
  endfunction

  function automatic int pair_top(input int slot, input int shift);
    int best;
    best = 0;
    for (int m = 0; m < POINTS; m++) begin
      int index;
      index = (m + shift + POINTS) % POINTS;
      if (slot_top[slot][index] + code_top[m] > best) best = slot_top[slot][index] + code_top[m];
    end
    return best;
  endfunction

  // Random component below the clip, with a random bit length
  function automatic int random_value();
    int length;
    int value;
    length = $urandom_range(DATA_W - 1, 0);
    value  = (length == 0) ? 0 : int'($urandom_range((1 << length) - 1, 0));
    if (value >= CLIP_FROM) value = CLIP_FROM - 1;
    return ($urandom_range(1, 0) != 0) ? value : -value;
  endfunction

  // ---------------------------------------------------------------------------
  // Drivers
  // ---------------------------------------------------------------------------
  task automatic idle_inputs();
    cmd.arm        = 1'b0;
    cmd.arm_code   = 1'b0;
    cmd.arm_slot   = '0;
    cmd.read_start = 1'b0;
    cmd.read_slot  = '0;
    cmd.read_shift = '0;
    xf.ready       = 1'b1;
    xf.start       = 1'b0;
    xf.in_shift    = '0;
    xf.in_exp      = '0;
    xf.out_exp     = '0;
    xf.done        = 1'b0;
    xf.done_sat    = 1'b0;
    wr_lane.valid  = 1'b0;
    wr_lane.index  = '0;
    wr_lane.re     = '0;
    wr_lane.im     = '0;
  endtask

  task automatic wait_ready();
    @(negedge clk);
    while (!cmd.ready) @(negedge clk);
  endtask

  task automatic write_spectrum(input bit code, input int slot, input kind_e kind);
    int re         [POINTS];
    int im         [POINTS];
    int order      [ BEATS];
    int top        [POINTS];
    int out_exp;
    bit done_sat;
    bit clipped;
    int stored_exp;
    bit sat;

    // Values
    for (int m = 0; m < POINTS; m++) begin
      re[m] = random_value();
      im[m] = random_value();
    end
    case (kind)
      KIND_CLIP: begin
        int point;
        point = $urandom_range(POINTS - 1, 0);
        if ($urandom_range(1, 0) != 0)
          re[point] = $urandom_range((1 << (DATA_W - 1)) - 1, CLIP_FROM);
        else im[point] = $urandom_range((1 << (DATA_W - 1)) - 1, CLIP_FROM);
      end
      KIND_NEAR: begin
        for (int count = 0; count < 4; count++) begin
          re[$urandom_range(POINTS-1, 0)] = CLIP_FROM - 1;
          im[$urandom_range(POINTS-1, 0)] = CLIP_FROM - 1;
          re[$urandom_range(POINTS-1, 0)] = DATA_MIN;
          im[$urandom_range(POINTS-1, 0)] = DATA_MIN;
        end
      end
      default: ;
    endcase

    done_sat = kind == KIND_DONE_SAT;
    case (kind)
      KIND_EXP_HIGH: out_exp = $urandom_range(EXP_MAX, EXP_MAX - STORED_EXP_OFFSET + 1);
      KIND_EXP_WIDE: out_exp = int'($urandom_range(EXP_MAX - EXP_MIN, 0)) + EXP_MIN;
      default:       out_exp = int'($urandom_range(80, 0)) - 40;
    endcase

    // Expected bit and exponent
    clipped = 1'b0;
    for (int m = 0; m < POINTS; m++) begin
      int stored_re;
      int stored_im;
      bit clip_re;
      bit clip_im;
      narrow(re[m], stored_re, clip_re);
      narrow(im[m], stored_im, clip_im);
      clipped |= clip_re || clip_im;
      top[m] = top_of(stored_re, stored_im);
    end
    stored_exp = out_exp + STORED_EXP_OFFSET;
    sat = done_sat || clipped || stored_exp > EXP_MAX;
    if (stored_exp > EXP_MAX) stored_exp = EXP_MAX;
    if (kind == KIND_CLIP && !clipped) begin
      $display("ERROR: %s: clip write did not clip in the model", NAME);
      errors++;
    end
    if (kind == KIND_NEAR && clipped) begin
      $display("ERROR: %s: near-clip write clipped in the model", NAME);
      errors++;
    end

    // Arm, beats in a random index order with gaps, done
    for (int beat = 0; beat < BEATS; beat++) order[beat] = beat;
    order.shuffle();

    wait_ready();
    cmd.arm      = 1'b1;
    cmd.arm_code = code;
    cmd.arm_slot = SLOT_W'(slot);
    @(negedge clk);
    cmd.arm = 1'b0;
    for (int beat = 0; beat < BEATS; beat++) begin
      while ($urandom_range(
          3, 0
      ) == 0) begin
        wr_lane.valid = 1'b0;
        @(negedge clk);
      end
      wr_lane.valid = 1'b1;
      wr_lane.index = INDEX_W'(order[beat]);
      for (int lane = 0; lane < LANES; lane++) begin
        wr_lane.re[lane] = DATA_W'(re[order[beat]+lane*BEATS]);
        wr_lane.im[lane] = DATA_W'(im[order[beat]+lane*BEATS]);
      end
      @(negedge clk);
    end
    wr_lane.valid = 1'b0;
    repeat ($urandom_range(4, 1)) @(negedge clk);
    if (cmd.ready) begin
      $display("ERROR: %s: ready before done of a write", NAME);
      errors++;
    end
    xf.done     = 1'b1;
    xf.done_sat = done_sat;
    xf.out_exp  = EXP_W'(out_exp);
    @(negedge clk);
    xf.done     = 1'b0;
    xf.done_sat = 1'b0;
    xf.out_exp  = '0;

    // Model update
    if (code) begin
      code_top     = top;
      code_exp     = stored_exp;
      code_sat     = sat;
      code_written = 1'b1;
    end else begin
      slot_was_sat[slot] = slot_written[slot] && slot_sat[slot];
      slot_top[slot]     = top;
      slot_exp[slot]     = stored_exp;
      slot_sat[slot]     = sat;
      slot_clipped[slot] = clipped;
      slot_written[slot] = 1'b1;
    end
    if (clipped) writes_clipped++;
    if (kind == KIND_NEAR) writes_near++;
  endtask

  // A done of another transform, with its own saturation, while no write is armed
  task automatic stray_done();
    wait_ready();
    xf.done     = 1'b1;
    xf.done_sat = 1'b1;
    xf.out_exp  = EXP_W'(EXP_MAX);
    @(negedge clk);
    xf.done     = 1'b0;
    xf.done_sat = 1'b0;
    xf.out_exp  = '0;
  endtask

  task automatic read_check(input int slot, input int shift);
    int expected_exp;
    bit expected_sat;
    int raw;
    bit seen_sat;
    int seen_exp;

    wait_ready();
    cmd.read_start = 1'b1;
    cmd.read_slot  = SLOT_W'(slot);
    cmd.read_shift = BIN_SHIFT_W'(shift);
    #1;
    seen_sat = cmd.read_sat;
    seen_exp = int'(cmd.src_exp);
    @(negedge clk);
    cmd.read_start = 1'b0;

    if (slot >= SLOTS) begin
      expected_sat = 1'b1;
      expected_exp = 0;
      reads_other_slot++;
    end else begin
      raw          = slot_exp[slot] + code_exp + pair_top(slot, shift) - SOURCE_EXP_OFFSET;
      expected_exp = raw > EXP_MAX ? EXP_MAX : raw < EXP_MIN ? EXP_MIN : raw;
      expected_sat = slot_sat[slot] || code_sat || raw > EXP_MAX || raw < EXP_MIN;
      if (slot_clipped[slot]) reads_clipped++;
      if (slot_was_sat[slot] && !expected_sat) reads_cleared++;
      if (!expected_sat) reads_clean++;
      if (code_sat) reads_code_sat++;
      if (raw > EXP_MAX || raw < EXP_MIN) reads_exp_range++;
    end
    reads++;

    if (seen_sat !== expected_sat || seen_exp != expected_exp) begin
      errors++;
      if (errors <= 20) begin
        $display("ERROR: %s: read slot %0d shift %0d: read_sat %0b src_exp %0d, expected %0b %0d",
                 NAME, slot, shift, seen_sat, seen_exp, expected_sat, expected_exp);
        if (slot < SLOTS) begin
          $display("ERROR: %s: slot exponent %0d, code exponent %0d, pair top %0d", NAME,
                   slot_exp[slot], code_exp, pair_top(slot, shift));
        end
      end
    end
  endtask

  task automatic read_all();
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (slot_written[slot]) begin
        for (int shift = -MAX_BIN_SHIFT; shift <= MAX_BIN_SHIFT; shift++) read_check(slot, shift);
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  initial begin
    int seed;
    done   = 1'b0;
    errors = 0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(SEED + 7919 * seed));
    idle_inputs();
    rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    // Every kind once per slot in turn, clean code spectrum
    write_spectrum(1'b1, 0, KIND_CLEAN);
    for (int slot = 0; slot < SLOTS; slot++) write_spectrum(1'b0, slot, kind_e'(slot % KINDS));
    write_spectrum(1'b0, 0, KIND_CLIP);
    read_all();

    // A done of another transform changes nothing
    stray_done();
    read_all();

    // Clean writes clear the bits of the slots they replace
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (slot_sat[slot]) write_spectrum(1'b0, slot, KIND_CLEAN);
    end
    read_all();

    // A saturated code spectrum flags every slot until a clean one replaces it
    write_spectrum(1'b1, 0, KIND_CLIP);
    read_all();
    write_spectrum(1'b0, SLOTS - 1, KIND_CLIP);
    write_spectrum(1'b1, 0, KIND_CLEAN);
    read_all();

    // Slot numbers the build does not have
    for (int slot = SLOTS; slot < SLOT_NUMBERS; slot++) read_check(slot, 0);

    // Random operations
    for (int round = 0; round < ROUNDS; round++) begin
      int choice;
      choice = $urandom_range(19, 0);
      if (choice == 0) begin
        write_spectrum(1'b1, 0, kind_e'($urandom_range(KINDS - 1, 0)));
      end else if (choice < 5) begin
        write_spectrum(1'b0, $urandom_range(SLOTS - 1, 0), kind_e'($urandom_range(KINDS - 1, 0)));
      end else if (choice == 5) begin
        stray_done();
      end else begin
        read_check($urandom_range(SLOTS - 1, 0), int'($urandom_range(2 * MAX_BIN_SHIFT, 0
                   )) - MAX_BIN_SHIFT);
      end
    end

    // Every outcome must have been reached
    if (reads_clipped == 0 || reads_cleared == 0 || reads_clean == 0 || reads_code_sat == 0 ||
        reads_exp_range == 0 || writes_clipped == 0 || writes_near == 0 ||
        (SLOTS < SLOT_NUMBERS && reads_other_slot == 0)) begin
      $display("ERROR: %s: an outcome was not reached", NAME);
      errors++;
    end
    $display("%s: %0d reads, %0d of clipped slots, %0d cleared by a rewrite, %0d clean,", NAME,
             reads, reads_clipped, reads_cleared, reads_clean);
    $display("%s: %0d with the code saturated, %0d with the exponent out of range, %0d errors",
             NAME, reads_code_sat, reads_exp_range, errors);
    done = 1'b1;
  end

endmodule
