// =============================================================================
// aq_transform_chk.sv  Assertions for aq_transform
// =============================================================================

module aq_transform_chk
  import aq_pkg::SHIFT_W;
  import aq_pkg::EXP_W;
  import aq_pkg::pow5;
  import aq_xf_pass_pkg::*;
#(
    parameter  int N1        = 8,
    parameter  int R5_DIGITS = 4,
    localparam int N2        = pow5(R5_DIGITS),
    localparam int POINTS    = N1 * N2,
    localparam int DEPTH     = POINTS / 5,
    localparam int INDEX_W   = $clog2(DEPTH)
) (
    input logic clk,
    input logic rst_n,

    // Transform control and lanes
    input logic                      ready,
    input logic                      start,
    input logic signed [SHIFT_W-1:0] in_shift,
    input logic signed [  EXP_W-1:0] in_exp,
    input logic signed [  EXP_W-1:0] out_exp,
    input logic                      done,
    input logic                      done_sat,
    input logic                      in_valid,
    input logic        [INDEX_W-1:0] in_index,
    input logic                      out_valid,
    input logic        [INDEX_W-1:0] out_index,

    // Pass control
    input logic                          load,
    input pass_kind_e                    load_kind,
    input logic        [DIGIT_SEL_W-1:0] load_digit,
    input logic signed [    SHIFT_W-1:0] pass_shift,
    input logic                          read_busy,
    input logic                          write_busy,
    input logic                          sat,
    input logic                          bits_valid,
    input logic        [     BITS_W-1:0] bits,

    // Steps
    input logic                          rd_valid,
    input logic [SLOTS-1:0]              rd_enable,
    input logic [SLOTS-1:0][ BANK_W-1:0] rd_bank,
    input logic [SLOTS-1:0][INDEX_W-1:0] rd_address,
    input logic                          wr_valid,
    input logic [SLOTS-1:0]              wr_enable,
    input logic [SLOTS-1:0][ BANK_W-1:0] wr_bank,
    input logic [SLOTS-1:0][INDEX_W-1:0] wr_address,
    input logic                          wr_step,
    input logic                          wr_final,

    // Bank ports
    input logic [SLOTS-1:0]              ram_rd_en,
    input logic [SLOTS-1:0][INDEX_W-1:0] ram_rd_addr,
    input logic [SLOTS-1:0]              ram_wr_en,
    input logic [SLOTS-1:0][INDEX_W-1:0] ram_wr_addr
);

  localparam int PASSES = pass_count(N1, R5_DIGITS);
  localparam int COUNT_W = $clog2(POINTS + 1);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // ---------------------------------------------------------------------------
  // Bank conflicts
  // ---------------------------------------------------------------------------
  for (genvar i = 0; i < SLOTS; i++) begin : gen_slot
    for (genvar j = i + 1; j < SLOTS; j++) begin : gen_pair
      reads_in_distinct_banks :
      assert property (rd_valid && rd_enable[i] && rd_enable[j] |-> rd_bank[i] != rd_bank[j]);

      writes_in_distinct_banks :
      assert property (wr_valid && wr_enable[i] && wr_enable[j] |-> wr_bank[i] != wr_bank[j]);
    end

    read_in_range :
    assert property (rd_valid && rd_enable[i] |-> rd_bank[i] < 5 && int'(rd_address[i]) < DEPTH);

    write_in_range :
    assert property (wr_valid && wr_enable[i] |-> wr_bank[i] < 5 && int'(wr_address[i]) < DEPTH);

    read_reaches_bank :
    assert property (rd_valid && rd_enable[i] |=> ram_rd_en[$past(
        rd_bank[i]
    )] && ram_rd_addr[$past(
        rd_bank[i]
    )] == $past(
        rd_address[i]
    ));

    write_reaches_bank :
    assert property (wr_valid && wr_enable[i] |=> ram_wr_en[$past(
        wr_bank[i]
    )] && ram_wr_addr[$past(
        wr_bank[i]
    )] == $past(
        wr_address[i]
    ));
  end

  for (genvar b = 0; b < SLOTS; b++) begin : gen_bank
    no_read_write_same_address :
    assert property (ram_rd_en[b] && ram_wr_en[b] |-> ram_rd_addr[b] != ram_wr_addr[b]);
  end

  // ---------------------------------------------------------------------------
  // Pass sequencing
  // ---------------------------------------------------------------------------
  logic                         active;
  logic       [     PASS_W-1:0] pass;
  pass_kind_e                   kind;
  logic       [    COUNT_W-1:0] in_points;
  logic       [    COUNT_W-1:0] read_points;
  logic       [    COUNT_W-1:0] write_points;
  logic       [    COUNT_W-1:0] out_points;
  pass_kind_e                   expected_kind;
  logic       [DIGIT_SEL_W-1:0] expected_digit;
  logic                         reads_memory;
  logic                         writes_memory;
  logic                         counts_ok;

  function automatic logic [COUNT_W-1:0] popcount(input logic [SLOTS-1:0] mask);
    logic [COUNT_W-1:0] total;
    total = '0;
    for (int i = 0; i < SLOTS; i++) total = total + COUNT_W'(mask[i]);
    return total;
  endfunction

  always_comb begin
    expected_kind = start ? PASS_R5_FIRST : pass_kind_of(N1, R5_DIGITS, int'(pass) + 1);
    expected_digit = start ? DIGIT_SEL_W'(R5_DIGITS - 1) :
        DIGIT_SEL_W'(pass_digit_of(N1, R5_DIGITS, int'(pass) + 1));
    reads_memory = kind != PASS_R5_FIRST;
    writes_memory = kind != PASS_R5_LAST;
    counts_ok = (reads_memory ? read_points == COUNT_W'(POINTS) : read_points == '0) &&
        (writes_memory ? write_points == COUNT_W'(POINTS) : write_points == '0);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active       <= 1'b0;
      pass         <= '0;
      kind         <= PASS_R5_FIRST;
      in_points    <= '0;
      read_points  <= '0;
      write_points <= '0;
      out_points   <= '0;
    end else begin
      if (rd_valid) read_points <= read_points + popcount(rd_enable);
      if (wr_valid) write_points <= write_points + popcount(wr_enable);
      if (in_valid) in_points <= in_points + COUNT_W'(SLOTS);
      if (out_valid) out_points <= out_points + COUNT_W'(SLOTS);
      if (done) active <= 1'b0;
      if (load) begin
        kind         <= load_kind;
        read_points  <= '0;
        write_points <= '0;
        if (start) begin
          active     <= 1'b1;
          pass       <= '0;
          in_points  <= '0;
          out_points <= '0;
        end else begin
          pass <= pass + 1'b1;
        end
      end
    end
  end

  start_only_when_ready :
  assert property (start |-> ready);

  start_loads_first_pass :
  assert property (start |-> load && load_kind == PASS_R5_FIRST);

  pass_order :
  assert property (load |-> load_kind == expected_kind && load_digit == expected_digit);

  pass_count_per_build :
  assert property (load && !start |-> int'(pass) + 1 < PASSES);

  load_after_drain :
  assert property (load |-> !read_busy && !write_busy);

  every_point_once_per_pass :
  assert property (active && load && !start |-> counts_ok);

  last_pass_points :
  assert property (done |-> counts_ok && kind == PASS_R5_LAST && int'(pass) == PASSES - 1);

  kernel_outputs_match_walker :
  assert property (wr_step |-> write_busy);

  last_write_ends_walk :
  assert property (wr_step && wr_final |=> !write_busy);

  // Passes after the first take their shift from the growth bound
  no_clip_after_first_pass :
  assert property (sat |-> kind == PASS_R5_FIRST);

  // ---------------------------------------------------------------------------
  // Input lanes
  // ---------------------------------------------------------------------------
  input_in_first_pass :
  assert property (in_valid |-> active && kind == PASS_R5_FIRST && in_points < COUNT_W'(POINTS));

  input_index_in_order :
  assert property (in_valid |-> COUNT_W'(in_index) * COUNT_W'(SLOTS) == in_points);

  // ---------------------------------------------------------------------------
  // Exponent and saturation
  // ---------------------------------------------------------------------------
  localparam int EXP_HIGH = (1 << (EXP_W - 1)) - 1;
  localparam int EXP_LOW = -(1 << (EXP_W - 1));

  logic signed [EXP_W-1:0] expected_exp;
  logic                    shift_pending;
  logic                    exp_held;
  logic                    first_pass_nonzero;
  logic                    clipped;
  int                      start_total;
  int                      pass_total;

  assign start_total = int'(in_exp) + int'(in_shift);
  assign pass_total  = int'(expected_exp) + int'(pass_shift);

  function automatic logic signed [EXP_W-1:0] bounded(input int total);
    if (total > EXP_HIGH) return EXP_W'(EXP_HIGH);
    if (total < EXP_LOW) return EXP_W'(EXP_LOW);
    return EXP_W'(total);
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      expected_exp       <= '0;
      shift_pending      <= 1'b0;
      exp_held           <= 1'b0;
      first_pass_nonzero <= 1'b0;
      clipped            <= 1'b0;
    end else begin
      shift_pending <= load && !start;
      if (sat) clipped <= 1'b1;
      if (bits_valid && kind == PASS_R5_FIRST) first_pass_nonzero <= bits != '0;
      if (shift_pending) begin
        expected_exp <= bounded(pass_total);
        if (pass_total != int'(bounded(pass_total))) exp_held <= 1'b1;
      end
      if (start) begin
        expected_exp       <= bounded(start_total);
        exp_held           <= start_total != int'(bounded(start_total));
        first_pass_nonzero <= 1'b0;
        clipped            <= 1'b0;
      end
    end
  end

  // A held exponent saturates the result unless the first pass wrote zeros
  done_saturation :
  assert property (done |-> done_sat == $past(clipped || (exp_held && first_pass_nonzero)));

  // ---------------------------------------------------------------------------
  // Output lanes and completion
  // ---------------------------------------------------------------------------
  logic [DEPTH-1:0] seen;

  // The property reads one bit of the vector. The wire is kept public, so the
  // simulator samples that bit alone and not the whole vector in every time step.
  logic             seen_at_out  /* verilator public_flat_rd */;
  assign seen_at_out = seen[out_index];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      seen <= '0;
    end else if (start) begin
      seen <= '0;
    end else if (out_valid && int'(out_index) < DEPTH) begin
      seen[out_index] <= 1'b1;
    end
  end

  output_in_last_pass :
  assert property (out_valid |-> active && kind == PASS_R5_LAST);

  output_index_in_range :
  assert property (out_valid |-> int'(out_index) < DEPTH);

  output_index_once :
  assert property (out_valid |-> !seen_at_out);

  output_exponent :
  assert property (out_valid |-> out_exp == expected_exp);

  done_after_last_beat :
  assert property (out_valid && out_points == COUNT_W'(POINTS - SLOTS) |=> done);

  done_only_after_last_beat :
  assert property (done |-> $past(out_valid) && out_points == COUNT_W'(POINTS));

  ready_at_done :
  assert property (done |-> ready);

  // ---------------------------------------------------------------------------
  // Cover points
  // ---------------------------------------------------------------------------
  // The shift of a pass is valid in the clock after its load
  logic pass_begun;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pass_begun <= 1'b0;
    end else begin
      pass_begun <= load;
    end
  end

  cp_xf_r5_first_shift_positive :
  cover property (pass_begun && kind == PASS_R5_FIRST && pass_shift > 0);

  cp_xf_r5_first_shift_zero :
  cover property (pass_begun && kind == PASS_R5_FIRST && pass_shift == 0);

  cp_xf_r5_first_shift_negative :
  cover property (pass_begun && kind == PASS_R5_FIRST && pass_shift < 0);

  cp_xf_r5_last_shift_positive :
  cover property (pass_begun && kind == PASS_R5_LAST && pass_shift > 0);

  cp_xf_r5_last_shift_zero :
  cover property (pass_begun && kind == PASS_R5_LAST && pass_shift == 0);

  cp_xf_r5_last_shift_negative :
  cover property (pass_begun && kind == PASS_R5_LAST && pass_shift < 0);

  if (R5_DIGITS >= 3) begin : gen_cover_r5_mid
    cp_xf_r5_mid_shift_positive :
    cover property (pass_begun && kind == PASS_R5_MID && pass_shift > 0);

    cp_xf_r5_mid_shift_zero :
    cover property (pass_begun && kind == PASS_R5_MID && pass_shift == 0);

    cp_xf_r5_mid_shift_negative :
    cover property (pass_begun && kind == PASS_R5_MID && pass_shift < 0);
  end

  if (N1 == 8) begin : gen_cover_p8
    cp_xf_p8_shift_positive :
    cover property (pass_begun && kind == PASS_P8 && pass_shift > 0);

    cp_xf_p8_shift_zero :
    cover property (pass_begun && kind == PASS_P8 && pass_shift == 0);

    cp_xf_p8_shift_negative :
    cover property (pass_begun && kind == PASS_P8 && pass_shift < 0);
  end else begin : gen_cover_p16_p2
    cp_xf_p16_shift_positive :
    cover property (pass_begun && kind == PASS_P16 && pass_shift > 0);

    cp_xf_p16_shift_zero :
    cover property (pass_begun && kind == PASS_P16 && pass_shift == 0);

    cp_xf_p16_shift_negative :
    cover property (pass_begun && kind == PASS_P16 && pass_shift < 0);

    cp_xf_p2_shift_positive :
    cover property (pass_begun && kind == PASS_P2 && pass_shift > 0);

    cp_xf_p2_shift_zero :
    cover property (pass_begun && kind == PASS_P2 && pass_shift == 0);

    cp_xf_p2_shift_negative :
    cover property (pass_begun && kind == PASS_P2 && pass_shift < 0);
  end

  cp_xf_pass_saturated :
  cover property (sat);

endmodule

bind aq_transform aq_transform_chk #(
    .N1       (N1),
    .R5_DIGITS(R5_DIGITS)
) u_aq_transform_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .ready      (ctl.ready),
    .start      (ctl.start),
    .in_shift   (ctl.in_shift),
    .in_exp     (ctl.in_exp),
    .out_exp    (ctl.out_exp),
    .done       (ctl.done),
    .done_sat   (ctl.done_sat),
    .in_valid   (in_lane.valid),
    .in_index   (in_lane.index),
    .out_valid  (out_lane.valid),
    .out_index  (out_lane.index),
    .load       (load),
    .load_kind  (load_kind),
    .load_digit (load_digit),
    .pass_shift (pass_shift),
    .read_busy  (u_address.read_busy),
    .write_busy (u_address.write_busy),
    .sat        (sat),
    .bits_valid (bits_valid),
    .bits       (bits),
    .rd_valid   (rd_valid),
    .rd_enable  (rd_enable),
    .rd_bank    (rd_bank),
    .rd_address (rd_address),
    .wr_valid   (wr_valid),
    .wr_enable  (wr_enable),
    .wr_bank    (wr_bank),
    .wr_address (wr_address),
    .wr_step    (wr_step),
    .wr_final   (wr_final),
    .ram_rd_en  (ram_rd_en),
    .ram_rd_addr(ram_rd_addr),
    .ram_wr_en  (ram_wr_en),
    .ram_wr_addr(ram_wr_addr)
);
