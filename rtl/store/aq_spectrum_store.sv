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
  localparam int SLOT_DEPTH = SLOTS * BEATS;
  localparam int SLOT_ADDR_W = $clog2(SLOT_DEPTH);
  localparam int WORD_W = 2 * SPEC_W;
  localparam int COUNT_W = $clog2(BEATS + 1);
  localparam int ROTATE_W = 3;

  // Stored values are the working values over 2^NARROW_SHIFT, and the
  // correlation input is the product of two stored values over 2^PRODUCT_SHIFT.
  localparam int NARROW_SHIFT = DATA_W - SPEC_W;
  localparam int PRODUCT_SHIFT = 2 * SPEC_W + 1 - DATA_W;

  // The product is below 2^18, and a radix-5 pass grows it by less than 8
  localparam logic signed [SHIFT_W-1:0] FIRST_PASS_SHIFT = SHIFT_W'(2);

  localparam int READ_STAGES = 7;
  localparam int WIDE_EXP_W = EXP_W + 2;
  localparam logic signed [WIDE_EXP_W-1:0] EXP_HIGH = WIDE_EXP_W'((1 << (EXP_W - 1)) - 1);
  localparam logic signed [WIDE_EXP_W-1:0] EXP_LOW = -WIDE_EXP_W'(1 << (EXP_W - 1));

  // ---------------------------------------------------------------------------
  // Write arming
  // ---------------------------------------------------------------------------
  logic                   write_armed;
  logic                   write_pending;
  logic                   write_code;
  logic [     SLOT_W-1:0] write_slot;
  logic [SLOT_ADDR_W-1:0] write_base;
  logic [    COUNT_W-1:0] write_count;
  logic                   write_beat;
  logic                   clip_sticky;

  assign write_beat = write_armed && wr_lane.valid;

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
      if (xf.done && !write_armed) write_pending <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (cmd.arm) begin
      write_code <= cmd.arm_code;
      write_slot <= cmd.arm_slot;
      write_base <= SLOT_ADDR_W'(cmd.arm_slot) * SLOT_ADDR_W'(BEATS);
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

  logic                               write_valid;
  logic [SLOT_ADDR_W-1:0]             write_address;
  logic [    INDEX_W-1:0]             write_index;
  logic [      LANES-1:0][WORD_W-1:0] write_word;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_valid <= 1'b0;
      clip_sticky <= 1'b0;
    end else begin
      write_valid <= write_beat;
      if (cmd.arm) clip_sticky <= 1'b0;
      else if (write_beat && |narrow_clip) clip_sticky <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    write_address <= write_base + SLOT_ADDR_W'(wr_lane.index);
    write_index   <= wr_lane.index;
    write_word    <= narrow_word;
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

  // The exponent of a stored spectrum is out_exp + NARROW_SHIFT
  assign stored_exp  = WIDE_EXP_W'(xf.out_exp) + WIDE_EXP_W'(NARROW_SHIFT);
  assign stored_over = stored_exp > EXP_HIGH;
  assign stored_sat  = xf.done_sat || clip_sticky || stored_over;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int slot = 0; slot < SLOTS; slot++) slot_exp[slot] <= '0;
      slot_sat <= '0;
      code_exp <= '0;
      code_sat <= 1'b0;
    end else if (xf.done && write_pending && !write_armed) begin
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
  // Read source settings
  // ---------------------------------------------------------------------------
  logic signed [     EXP_W-1:0] read_slot_exp;
  logic                         read_slot_sat;
  logic signed [WIDE_EXP_W-1:0] source_exp;
  logic                         source_over;

  always_comb begin
    read_slot_exp = '0;
    read_slot_sat = 1'b0;
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (cmd.read_slot == SLOT_W'(slot)) begin
        read_slot_exp = slot_exp[slot];
        read_slot_sat = slot_sat[slot];
      end
    end
  end

  assign source_exp = WIDE_EXP_W'(read_slot_exp) + WIDE_EXP_W'(code_exp) +
      WIDE_EXP_W'(PRODUCT_SHIFT);
  assign source_over = source_exp > EXP_HIGH || source_exp < EXP_LOW;

  assign cmd.src_shift = FIRST_PASS_SHIFT;
  assign cmd.src_exp = source_exp > EXP_HIGH ? EXP_W'(EXP_HIGH) :
      source_exp < EXP_LOW ? EXP_W'(EXP_LOW) : EXP_W'(source_exp);
  assign cmd.read_sat = read_slot_sat || code_sat || source_over;

  // ---------------------------------------------------------------------------
  // Read sequence
  // ---------------------------------------------------------------------------
  // X[(m + k) mod N] of lane j sits at address (m0 + k) mod N/5 of bank
  // j + rotate, rotate being -1, 0 or +1 (mod 5) depending on the wrap.
  localparam logic [INDEX_W-1:0] INDEX_LAST = INDEX_W'(BEATS - 1);
  localparam logic [ROTATE_W-1:0] ROTATE_LAST = ROTATE_W'(LANES - 1);

  logic                   reading;
  logic                   read_issue;
  logic [    INDEX_W-1:0] read_index;
  logic [    INDEX_W-1:0] shifted_index;
  logic [   ROTATE_W-1:0] rotate;
  logic [SLOT_ADDR_W-1:0] read_base;
  logic [  READ_STAGES:1] read_valid;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_issue <= 1'b0;
      read_index <= '0;
    end else if (cmd.read_start) begin
      read_issue <= 1'b1;
      read_index <= '0;
    end else if (read_issue) begin
      read_issue <= read_index != INDEX_LAST;
      read_index <= read_index + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (cmd.read_start) begin
      read_base <= SLOT_ADDR_W'(cmd.read_slot) * SLOT_ADDR_W'(BEATS);
      if (cmd.read_shift < 0) begin
        shifted_index <= INDEX_W'(BEATS + int'(cmd.read_shift));
        rotate        <= ROTATE_LAST;
      end else begin
        shifted_index <= INDEX_W'(cmd.read_shift);
        rotate        <= '0;
      end
    end else if (read_issue) begin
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
      read_valid <= {read_valid[READ_STAGES-1:1], read_issue};
    end
  end

  assign reading = read_issue || |read_valid;

  // Addresses, registered in front of the banks
  logic [SLOT_ADDR_W-1:0] slot_read_address;
  logic [INDEX_W-1:0] code_read_address;
  logic [ROTATE_W-1:0] rotate_address;

  always_ff @(posedge clk) begin
    slot_read_address <= read_base + SLOT_ADDR_W'(shifted_index);
    code_read_address <= read_index;
    rotate_address    <= rotate;
  end

  // ---------------------------------------------------------------------------
  // Banks
  // ---------------------------------------------------------------------------
  logic [LANES-1:0][WORD_W-1:0] slot_data;
  logic [LANES-1:0][WORD_W-1:0] code_data;
  logic                         slot_write;
  logic                         code_write;
  logic                         bank_read;

  assign slot_write = write_valid && !write_code;
  assign code_write = write_valid && write_code;
  assign bank_read  = read_valid[1];

  for (genvar bank = 0; bank < LANES; bank++) begin : gen_bank
    aq_ram_sp #(
        .DEPTH(SLOT_DEPTH),
        .WIDTH(WORD_W)
    ) u_slot_bank (
        .clk    (clk),
        .en     (slot_write || bank_read),
        .we     (slot_write),
        .addr   (slot_write ? write_address : slot_read_address),
        .wr_data(write_word[bank]),
        .rd_data(slot_data[bank])
    );

    aq_ram_sp #(
        .DEPTH(BEATS),
        .WIDTH(WORD_W)
    ) u_code_bank (
        .clk    (clk),
        .en     (code_write || bank_read),
        .we     (code_write),
        .addr   (code_write ? write_index : code_read_address),
        .wr_data(write_word[bank]),
        .rd_data(code_data[bank])
    );
  end

  // ---------------------------------------------------------------------------
  // Bank rotation
  // ---------------------------------------------------------------------------
  logic [ROTATE_W-1:0]               rotate_read;
  logic [   LANES-1:0][ROTATE_W-1:0] bank_of_lane;
  logic [ INDEX_W-1:0]               index_pipe   [2:READ_STAGES];
  logic [   LANES-1:0][  WORD_W-1:0] x_word;
  logic [   LANES-1:0][  WORD_W-1:0] c_word;

  always_ff @(posedge clk) begin
    rotate_read   <= rotate_address;
    index_pipe[2] <= code_read_address;
    for (int stage = 3; stage <= READ_STAGES; stage++) index_pipe[stage] <= index_pipe[stage-1];
  end

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      logic [ROTATE_W:0] bank_sum;
      bank_sum = (ROTATE_W + 1)'(lane) + (ROTATE_W + 1)'(rotate_read);
      if (bank_sum >= (ROTATE_W + 1)'(LANES)) bank_sum = bank_sum - (ROTATE_W + 1)'(LANES);
      bank_of_lane[lane] = ROTATE_W'(bank_sum);
    end
  end

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      x_word[lane] <= slot_data[bank_of_lane[lane]];
      c_word[lane] <= code_data[lane];
    end
  end

  // ---------------------------------------------------------------------------
  // Conjugate products
  // ---------------------------------------------------------------------------
  logic [LANES-1:0][DATA_W-1:0] product_re;
  logic [LANES-1:0][DATA_W-1:0] product_im;

  for (genvar lane = 0; lane < LANES; lane++) begin : gen_product
    aq_store_cmul u_cmul (
        .clk (clk),
        .x_re(x_word[lane][WORD_W-1:SPEC_W]),
        .x_im(x_word[lane][SPEC_W-1:0]),
        .c_re(c_word[lane][WORD_W-1:SPEC_W]),
        .c_im(c_word[lane][SPEC_W-1:0]),
        .y_re(product_re[lane]),
        .y_im(product_im[lane])
    );
  end

  assign rd_lane.valid = read_valid[READ_STAGES];
  assign rd_lane.index = index_pipe[READ_STAGES];
  assign rd_lane.re    = product_re;
  assign rd_lane.im    = product_im;

  // ---------------------------------------------------------------------------
  // Ready
  // ---------------------------------------------------------------------------
  assign cmd.ready = !write_pending && !write_valid && !reading;

endmodule
