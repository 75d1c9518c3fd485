// =============================================================================
// aq_xf_address.sv  Read and write point generation for every pass
// =============================================================================

module aq_xf_address
  import aq_pkg::pow5;
  import aq_xf_pass_pkg::*;
#(
    parameter  int N1        = 8,
    parameter  int R5_DIGITS = 4,
    localparam int N2        = pow5(R5_DIGITS),
    localparam int INDEX_W   = $clog2(N1 * N2 / 5),
    localparam int TW_W      = $clog2(N2)
) (
    input logic clk,
    input logic rst_n,

    // Pass load
    input logic                         load,
    input pass_kind_e                   load_kind,
    input logic       [DIGIT_SEL_W-1:0] load_digit,

    // Read side
    input  logic                          lane_valid,
    output logic                          rd_side_valid,
    output logic [      3:0][   TW_W-1:0] rd_twiddle,
    output logic [      1:0][P2_TW_W-1:0] rd_p2_twiddle,
    output logic                          rd_unit_end,
    output logic                          rd_final,
    output logic [SLOTS-1:0][ BANK_W-1:0] rd_lane_sel,
    output logic                          rd_valid,
    output logic [SLOTS-1:0]              rd_enable,
    output logic [SLOTS-1:0][ BANK_W-1:0] rd_bank,
    output logic [SLOTS-1:0][INDEX_W-1:0] rd_address,

    // Write side
    input  logic                            wr_step,
    output logic [INDEX_W-1:0]              out_index,
    output logic [  SLOTS-1:0][ BANK_W-1:0] out_sel,
    output logic                            wr_valid,
    output logic [  SLOTS-1:0]              wr_enable,
    output logic [  SLOTS-1:0][ BANK_W-1:0] wr_bank,
    output logic [  SLOTS-1:0][INDEX_W-1:0] wr_address
);

  // ---------------------------------------------------------------------------
  // Constants
  // ---------------------------------------------------------------------------
  localparam int N1_W = $clog2(N1);
  localparam int POINTS_DIV5 = N1 * N2 / 5;
  localparam int LANE_INVERSE = lane_step_inverse(N1);

  // ---------------------------------------------------------------------------
  // Read walker
  // ---------------------------------------------------------------------------
  pass_kind_e                                rd_kind;
  logic       [DIGIT_SEL_W-1:0]              rd_digit_sel;
  logic       [       N1_W-1:0]              rd_group;
  logic       [  R5_DIGITS-1:0][DIGIT_W-1:0] rd_digit;
  logic                                      rd_final_step;
  logic                                      rd_step;
  logic                                      read_busy;

  assign rd_step = read_busy && (rd_kind != PASS_R5_FIRST || lane_valid);

  aq_xf_walk #(
      .N1       (N1),
      .R5_DIGITS(R5_DIGITS)
  ) u_read_walk (
      .clk       (clk),
      .rst_n     (rst_n),
      .load      (load),
      .load_kind (load_kind),
      .load_digit(load_digit),
      .step      (rd_step),
      .busy      (read_busy),
      .final_step(rd_final_step),
      .kind      (rd_kind),
      .digit_sel (rd_digit_sel),
      .group     (rd_group),
      .digit     (rd_digit)
  );

  aq_xf_locate #(
      .N1        (N1),
      .R5_DIGITS (R5_DIGITS),
      .WRITE_SIDE(1'b0)
  ) u_read_locate (
      .clk      (clk),
      .rst_n    (rst_n),
      .step     (rd_step),
      .kind     (rd_kind),
      .digit_sel(rd_digit_sel),
      .group    (rd_group),
      .digit    (rd_digit),
      .valid    (rd_valid),
      .enable   (rd_enable),
      .bank     (rd_bank),
      .address  (rd_address)
  );

  // ---------------------------------------------------------------------------
  // Twiddle exponents and lane order
  // ---------------------------------------------------------------------------
  // Output q of a radix-5 butterfly on digit p takes W_N2^(q r 5^t), with r the
  // digits below p and t = R5_DIGITS - 1 - p, so r 5^t is r shifted up t digits.
  logic [     TW_W-1:0]              twiddle_base;
  logic [R5_DIGITS-2:0][DIGIT_W-1:0] twiddle_digit;
  int                                twiddle_shift;

  always_comb begin
    twiddle_shift = R5_DIGITS - 1 - int'(rd_digit_sel);
    twiddle_base  = '0;
    for (int j = 0; j < R5_DIGITS - 1; j++) begin
      twiddle_digit[j] = (j >= twiddle_shift) ? rd_digit[j-twiddle_shift] : '0;
      twiddle_base = twiddle_base + TW_W'(twiddle_digit[j]) * TW_W'(pow5(j));
    end
  end

  // First pass: lane j carries top digit d + (N1 mod 5) j
  logic [SLOTS-1:0][BANK_W-1:0] lane_sel;

  always_comb begin
    for (int m = 0; m < SLOTS; m++) begin
      lane_sel[m] = fold5(6'((m + 5 - int'(rd_digit[R5_DIGITS-1])) * LANE_INVERSE));
    end
  end

  logic unit_end;

  always_comb begin
    case (rd_kind)
      PASS_P8:  unit_end = rd_group[0];
      PASS_P16: unit_end = rd_group[1:0] == 2'd3;
      default:  unit_end = 1'b1;
    endcase
  end

  // ---------------------------------------------------------------------------
  // Read side information, stage 1
  // ---------------------------------------------------------------------------
  logic                          side_valid_1;
  logic [ TW_W-1:0]              twiddle_1;
  logic [      1:0][P2_TW_W-1:0] p2_twiddle_1;
  logic                          unit_end_1;
  logic                          final_1;
  logic [SLOTS-1:0][ BANK_W-1:0] lane_sel_1;

  always_ff @(posedge clk) begin
    if (!rst_n) side_valid_1 <= 1'b0;
    else side_valid_1 <= rd_step;
  end

  always_ff @(posedge clk) begin
    if (rd_step) begin
      twiddle_1       <= twiddle_base;
      p2_twiddle_1[0] <= P2_TW_W'({rd_group[2:0], 1'b0});
      p2_twiddle_1[1] <= P2_TW_W'({rd_group[2:0], 1'b1});
      unit_end_1      <= unit_end;
      final_1         <= rd_final_step;
      lane_sel_1      <= lane_sel;
    end
  end

  // ---------------------------------------------------------------------------
  // Read side information, stage 2
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) rd_side_valid <= 1'b0;
    else rd_side_valid <= side_valid_1;
  end

  always_ff @(posedge clk) begin
    if (side_valid_1) begin
      rd_twiddle[0] <= twiddle_1;
      rd_twiddle[1] <= twiddle_1 << 1;
      rd_twiddle[2] <= twiddle_1 + (twiddle_1 << 1);
      rd_twiddle[3] <= twiddle_1 << 2;
      rd_p2_twiddle <= p2_twiddle_1;
      rd_unit_end   <= unit_end_1;
      rd_final      <= final_1;
      rd_lane_sel   <= lane_sel_1;
    end
  end

  // ---------------------------------------------------------------------------
  // Write walker
  // ---------------------------------------------------------------------------
  pass_kind_e                                wr_kind;
  logic       [DIGIT_SEL_W-1:0]              wr_digit_sel;
  logic       [       N1_W-1:0]              wr_group;
  logic       [  R5_DIGITS-1:0][DIGIT_W-1:0] wr_digit;
  logic                                      wr_walk_step;
  logic                                      write_busy;

  // The kernel tag marks the last write of a pass, so the walker's own flag is spare
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                      wr_final_step;
  /* verilator lint_on UNUSEDSIGNAL */

  assign wr_walk_step = wr_step && write_busy;

  aq_xf_walk #(
      .N1       (N1),
      .R5_DIGITS(R5_DIGITS)
  ) u_write_walk (
      .clk       (clk),
      .rst_n     (rst_n),
      .load      (load),
      .load_kind (load_kind),
      .load_digit(load_digit),
      .step      (wr_walk_step),
      .busy      (write_busy),
      .final_step(wr_final_step),
      .kind      (wr_kind),
      .digit_sel (wr_digit_sel),
      .group     (wr_group),
      .digit     (wr_digit)
  );

  aq_xf_locate #(
      .N1        (N1),
      .R5_DIGITS (R5_DIGITS),
      .WRITE_SIDE(1'b1)
  ) u_write_locate (
      .clk      (clk),
      .rst_n    (rst_n),
      .step     (wr_walk_step),
      .kind     (wr_kind),
      .digit_sel(wr_digit_sel),
      .group    (wr_group),
      .digit    (wr_digit),
      .valid    (wr_valid),
      .enable   (wr_enable),
      .bank     (wr_bank),
      .address  (wr_address)
  );

  // ---------------------------------------------------------------------------
  // Output map of the last pass
  // ---------------------------------------------------------------------------
  // The butterfly at (k1, c) holds k = (N2 k1 + N1 c + q N/5) mod N, kept as
  // index plus lane rotation. c steps by one, and k1 steps when c wraps.
  logic [INDEX_W-1:0] map_index;
  logic [ BANK_W-1:0] map_rotation;
  logic [INDEX_W-1:0] row_index;
  logic [ BANK_W-1:0] row_rotation;
  logic               column_wrap;
  logic [INDEX_W-1:0] map_sum;
  logic [INDEX_W-1:0] row_sum;

  always_comb begin
    column_wrap = 1'b1;
    for (int i = 1; i < R5_DIGITS; i++) column_wrap = column_wrap & (wr_digit[i] == DIGIT_W'(4));
  end

  // Both sums are formed at once and the wrapped one is taken when it is not negative
  logic [INDEX_W:0] map_wrap;
  logic [INDEX_W:0] row_wrap;

  assign map_sum  = map_index + INDEX_W'(N1);
  assign map_wrap = {1'b0, map_index} - (INDEX_W + 1)'(POINTS_DIV5 - N1);
  assign row_sum  = row_index + INDEX_W'(N2);
  assign row_wrap = {1'b0, row_index} - (INDEX_W + 1)'(POINTS_DIV5 - N2);

  function automatic logic [BANK_W-1:0] rotate_next(input logic [BANK_W-1:0] rotation);
    return (rotation == BANK_W'(4)) ? '0 : rotation + 1'b1;
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      map_index    <= '0;
      map_rotation <= '0;
      row_index    <= '0;
      row_rotation <= '0;
    end else if (load) begin
      map_index    <= '0;
      map_rotation <= '0;
      row_index    <= INDEX_W'(N2);
      row_rotation <= '0;
    end else if (wr_walk_step && wr_kind == PASS_R5_LAST) begin
      if (column_wrap) begin
        map_index    <= row_index;
        map_rotation <= row_rotation;
        if (!row_wrap[INDEX_W]) begin
          row_index    <= row_wrap[INDEX_W-1:0];
          row_rotation <= rotate_next(row_rotation);
        end else begin
          row_index <= row_sum;
        end
      end else if (!map_wrap[INDEX_W]) begin
        map_index    <= map_wrap[INDEX_W-1:0];
        map_rotation <= rotate_next(map_rotation);
      end else begin
        map_index <= map_sum;
      end
    end
  end

  // Output q of the butterfly goes to lane (rotation + q) mod 5
  always_ff @(posedge clk) begin
    if (wr_walk_step) begin
      out_index <= map_index;
      for (int j = 0; j < SLOTS; j++) begin
        out_sel[j] <= fold5(6'(j + 5) - 6'(map_rotation));
      end
    end
  end

endmodule
