// =============================================================================
// aq_xf_address_prove.sv  Proof harness for aq_xf_address, one pass kind
// =============================================================================

module aq_xf_address_prove
  import aq_pkg::pow5;
  import aq_xf_pass_pkg::*;
#(
    parameter int N1        = 8,
    parameter int R5_DIGITS = 2,
    parameter int KIND      = 0,
    parameter int DIGIT     = 0
) (
    input logic clk,
    input logic rst_n,
    input logic load,
    input logic lane_valid,
    input logic wr_step
);

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------
  localparam int N2 = pow5(R5_DIGITS);
  localparam int DEPTH = N1 * N2 / 5;
  localparam int INDEX_W = $clog2(DEPTH);
  localparam int N1_W = $clog2(N1);
  localparam int TW_W = $clog2(N2);
  localparam int COUNT_W = $clog2(8 * N2 + 1);

  localparam pass_kind_e PASS = pass_kind_e'(KIND);

  localparam int TOTAL = (PASS == PASS_P8) ? 2 * N2 :
                         (PASS == PASS_P16 || PASS == PASS_P2) ? 8 * N2 : DEPTH;
  localparam logic [SLOTS-1:0] READ_SLOTS =
      (PASS == PASS_R5_FIRST) ? 5'b00000 : (PASS == PASS_R5_MID || PASS == PASS_R5_LAST) ?
      5'b11111 : 5'b01111;
  localparam logic [SLOTS-1:0] WRITE_SLOTS =
      (PASS == PASS_R5_LAST) ? 5'b00000 : (PASS == PASS_R5_FIRST || PASS == PASS_R5_MID) ?
      5'b11111 : 5'b01111;

  typedef logic [COUNT_W-1:0] count_t;
  typedef logic [R5_DIGITS-1:0][DIGIT_W-1:0] digits_t;

  // ---------------------------------------------------------------------------
  // Design
  // ---------------------------------------------------------------------------
  logic                            rd_side_valid;
  logic [        3:0][   TW_W-1:0] rd_twiddle;
  logic [        1:0][P2_TW_W-1:0] rd_p2_twiddle;
  logic                            rd_unit_end;
  logic                            rd_final;
  logic [  SLOTS-1:0][ BANK_W-1:0] rd_lane_sel;
  logic                            rd_valid;
  logic [  SLOTS-1:0]              rd_enable;
  logic [  SLOTS-1:0][ BANK_W-1:0] rd_bank;
  logic [  SLOTS-1:0][INDEX_W-1:0] rd_address;
  logic [INDEX_W-1:0]              out_index;
  logic [  SLOTS-1:0][ BANK_W-1:0] out_sel;
  logic                            wr_valid;
  logic [  SLOTS-1:0]              wr_enable;
  logic [  SLOTS-1:0][ BANK_W-1:0] wr_bank;
  logic [  SLOTS-1:0][INDEX_W-1:0] wr_address;

  aq_xf_address #(
      .N1       (N1),
      .R5_DIGITS(R5_DIGITS)
  ) u_address (
      .clk          (clk),
      .rst_n        (rst_n),
      .load         (load),
      .load_kind    (PASS),
      .load_digit   (DIGIT_SEL_W'(DIGIT)),
      .lane_valid   (lane_valid),
      .rd_side_valid(rd_side_valid),
      .rd_twiddle   (rd_twiddle),
      .rd_p2_twiddle(rd_p2_twiddle),
      .rd_unit_end  (rd_unit_end),
      .rd_final     (rd_final),
      .rd_lane_sel  (rd_lane_sel),
      .rd_valid     (rd_valid),
      .rd_enable    (rd_enable),
      .rd_bank      (rd_bank),
      .rd_address   (rd_address),
      .wr_step      (wr_step),
      .out_index    (out_index),
      .out_sel      (out_sel),
      .wr_valid     (wr_valid),
      .wr_enable    (wr_enable),
      .wr_bank      (wr_bank),
      .wr_address   (wr_address)
  );

  logic       read_busy;
  logic       write_busy;
  logic       read_step;
  logic       write_step;
  logic [2:0] read_stages;
  logic [2:0] write_stages;
  logic       side_1;

  assign read_busy = u_address.read_busy;
  assign write_busy = u_address.write_busy;
  assign read_step = u_address.rd_step;
  assign write_step = u_address.wr_walk_step;
  assign read_stages = {u_address.u_read_locate.valid_1, u_address.u_read_locate.valid_2, rd_valid};
  assign write_stages = {
    u_address.u_write_locate.valid_1, u_address.u_write_locate.valid_2, wr_valid
  };
  assign side_1 = u_address.side_valid_1;

  // ---------------------------------------------------------------------------
  // Reference walk: step index to butterfly or column, and slot to point
  // ---------------------------------------------------------------------------
  function automatic logic [N1_W-1:0] ref_group(input count_t step);
    count_t rest;
    case (PASS)
      PASS_R5_FIRST:     return N1_W'(step % N1);
      PASS_P8:           return N1_W'(step % 2);
      PASS_P16, PASS_P2: return N1_W'(step % 8);
      default: begin
        rest = step;
        for (int i = R5_DIGITS - 1; i >= 0; i--) begin
          if (i != DIGIT) rest = rest / 5;
        end
        return N1_W'(rest);
      end
    endcase
  endfunction

  function automatic digits_t ref_digits(input count_t step);
    count_t  rest;
    digits_t digits;
    digits = '0;
    case (PASS)
      PASS_R5_FIRST: begin
        rest = step % N2;
        for (int i = 0; i < R5_DIGITS; i++) begin
          digits[i] = DIGIT_W'(rest % 5);
          rest      = rest / 5;
        end
      end
      PASS_P8, PASS_P16, PASS_P2: begin
        rest = (PASS == PASS_P8) ? step / 2 : step / 8;
        for (int i = 0; i < R5_DIGITS; i++) begin
          digits[i] = DIGIT_W'(rest % 5);
          rest      = rest / 5;
        end
      end
      default: begin
        rest = step;
        for (int i = R5_DIGITS - 1; i >= 0; i--) begin
          if (i != DIGIT) begin
            digits[i] = DIGIT_W'(rest % 5);
            rest      = rest / 5;
          end
        end
      end
    endcase
    return digits;
  endfunction

  // n1 and n2 of slot i of a step
  function automatic int ref_n1(input count_t step, input int slot);
    int group;
    group = int'(ref_group(step));
    case (PASS)
      PASS_P8, PASS_P2: return 4 * group + slot;
      PASS_P16:         return 2 * (4 * (group % 4) + slot) + group / 4;
      PASS_R5_LAST:     return (N1 == 32) ? 2 * (group % 16) + group / 16 : group;
      default:          return group;
    endcase
  endfunction

  function automatic int ref_n2(input count_t step, input int slot);
    digits_t digits;
    int      value;
    digits = ref_digits(step);
    if (PASS == PASS_R5_FIRST || PASS == PASS_R5_MID || PASS == PASS_R5_LAST) begin
      digits[DIGIT] = DIGIT_W'(slot);
    end
    value = 0;
    for (int i = R5_DIGITS - 1; i >= 0; i--) value = value * 5 + int'(digits[i]);
    return value;
  endfunction

  // Bank (n1 + sum of base-5 digits of n2) mod 5, address n1 N2/5 + n2/5
  function automatic logic [BANK_W-1:0] ref_bank(input count_t step, input int slot);
    int n2;
    int sum;
    n2  = ref_n2(step, slot);
    sum = ref_n1(step, slot);
    for (int i = 0; i < R5_DIGITS; i++) begin
      sum = sum + n2 % 5;
      n2  = n2 / 5;
    end
    return BANK_W'(sum % 5);
  endfunction

  function automatic logic [INDEX_W-1:0] ref_address(input count_t step, input int slot);
    return INDEX_W'(ref_n1(step, slot) * (N2 / 5) + ref_n2(step, slot) / 5);
  endfunction

  // ---------------------------------------------------------------------------
  // Environment
  // ---------------------------------------------------------------------------
  logic   first = 1'b1;
  logic   open;
  count_t read_count;
  count_t read_out;
  count_t write_count;
  count_t write_out;
  logic   idle;

  always_ff @(posedge clk) first <= 1'b0;

  assign idle = !read_busy && !write_busy && read_stages == '0 && write_stages == '0 &&
      !side_1 && !rd_side_valid;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open        <= 1'b0;
      read_count  <= '0;
      read_out    <= '0;
      write_count <= '0;
      write_out   <= '0;
    end else if (load) begin
      open        <= 1'b1;
      read_count  <= '0;
      read_out    <= '0;
      write_count <= '0;
      write_out   <= '0;
    end else begin
      if (read_step) read_count <= read_count + 1'b1;
      if (rd_valid) read_out <= read_out + 1'b1;
      if (write_step) write_count <= write_count + 1'b1;
      if (wr_valid) write_out <= write_out + 1'b1;
    end
  end

  // Reset once at the start, loads only when drained, and a point is written
  // only after its read has left the generator (the kernels sit in between).
  always_comb begin
    assume (rst_n == !first);
    if (load) assume (idle);
    if (write_step) assume (write_count < read_out);
  end

  // ---------------------------------------------------------------------------
  // Walk invariants
  // ---------------------------------------------------------------------------
  always_comb begin
    if (rst_n && !first) begin
      if (!open) begin
        assert (idle);
        assert (read_count == '0 && write_count == '0);
      end
      if (open) begin
        assert (u_address.rd_kind == PASS && int'(u_address.rd_digit_sel) == DIGIT);
        assert (u_address.wr_kind == PASS && int'(u_address.wr_digit_sel) == DIGIT);
        assert (read_busy == (read_count < count_t'(TOTAL)));
        assert (write_busy == (write_count < count_t'(TOTAL)));
      end
      if (read_busy) begin
        assert (u_address.rd_group == ref_group(read_count));
        assert (u_address.rd_digit == ref_digits(read_count));
      end
      if (write_busy) begin
        assert (u_address.wr_group == ref_group(write_count));
        assert (u_address.wr_digit == ref_digits(write_count));
      end
      assert (read_count == read_out + count_t'(read_stages[2]) + count_t'(read_stages[1]) +
              count_t'(read_stages[0]));
      assert (write_count == write_out + count_t'(write_stages[2]) + count_t'(write_stages[1]) +
              count_t'(write_stages[0]));
      assert (side_1 == read_stages[2] && rd_side_valid == read_stages[1]);
      assert (write_count <= read_out);
    end
  end

  // ---------------------------------------------------------------------------
  // Bank conflicts and point locations
  // ---------------------------------------------------------------------------
  always_comb begin
    if (rst_n && !first) begin
      if (!rd_valid) assert (rd_enable == '0);
      if (!wr_valid) assert (wr_enable == '0);
      if (rd_valid) assert (rd_enable == READ_SLOTS);
      if (wr_valid) assert (wr_enable == WRITE_SLOTS);

      for (int i = 0; i < SLOTS; i++) begin
        for (int j = i + 1; j < SLOTS; j++) begin
          if (rd_enable[i] && rd_enable[j]) assert (rd_bank[i] != rd_bank[j]);
          if (wr_enable[i] && wr_enable[j]) assert (wr_bank[i] != wr_bank[j]);
        end
        for (int j = 0; j < SLOTS; j++) begin
          if (rd_enable[i] && wr_enable[j]) begin
            assert (rd_bank[i] != wr_bank[j] || rd_address[i] != wr_address[j]);
          end
        end
        if (rd_enable[i]) begin
          assert (rd_bank[i] < 5 && int'(rd_address[i]) < DEPTH);
          assert (rd_bank[i] == ref_bank(read_out, i));
          assert (rd_address[i] == ref_address(read_out, i));
        end
        if (wr_enable[i]) begin
          assert (wr_bank[i] < 5 && int'(wr_address[i]) < DEPTH);
          assert (wr_bank[i] == ref_bank(write_out, i));
          assert (wr_address[i] == ref_address(write_out, i));
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Reachability
  // ---------------------------------------------------------------------------
  localparam int COVER_DONE_MAX = 56;  // a whole pass fits the cover depth

  if (PASS == PASS_R5_FIRST) begin : gen_cover_first
    always_comb begin
      if (rst_n && !first) cover (wr_valid && wr_enable != '0 && rd_side_valid);
    end
  end else if (PASS == PASS_R5_LAST) begin : gen_cover_last
    always_comb begin
      if (rst_n && !first) cover (rd_valid && rd_enable != '0 && wr_valid);
    end
  end else begin : gen_cover_both
    always_comb begin
      if (rst_n && !first) cover (rd_valid && rd_enable != '0 && wr_valid && wr_enable != '0);
    end
  end

  if (TOTAL <= COVER_DONE_MAX) begin : gen_cover_done
    always_comb begin
      if (rst_n && !first) cover (open && idle && read_out == count_t'(TOTAL));
    end
  end

endmodule
