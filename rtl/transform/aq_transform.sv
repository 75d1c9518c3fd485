// =============================================================================
// aq_transform.sv  Banked Good-Thomas FFT with block floating point
// =============================================================================

module aq_transform
  import aq_pkg::DATA_W;
  import aq_pkg::SHIFT_W;
  import aq_pkg::pow5;
  import aq_xf_pass_pkg::*;
#(
    parameter int N1        = 8,
    parameter int R5_DIGITS = 4
) (
    input logic                  clk,
    input logic                  rst_n,
          aq_xform_ctl_if.engine ctl,
          aq_lane_if.sink        in_lane,
          aq_lane_if.source      out_lane
);

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------
  localparam int N2 = pow5(R5_DIGITS);
  localparam int DEPTH = N1 * N2 / 5;
  localparam int INDEX_W = $clog2(DEPTH);
  localparam int TW_W = $clog2(N2);
  localparam int WORD_W = 2 * DATA_W;
  localparam int SIDE_W = 4 * TW_W + 2 * P2_TW_W + 2;

  if (N1 != 8 && N1 != 32) begin : gen_n1_check
    $error("aq_transform: N1 must be 8 or 32");
  end

  if (R5_DIGITS < 2 || R5_DIGITS > 4) begin : gen_digits_check
    $error("aq_transform: R5_DIGITS must be 2, 3 or 4");
  end

  // ---------------------------------------------------------------------------
  // Sequencer
  // ---------------------------------------------------------------------------
  logic                          load;
  pass_kind_e                    load_kind;
  logic        [DIGIT_SEL_W-1:0] load_digit;
  pass_kind_e                    pass_kind;
  logic signed [    SHIFT_W-1:0] pass_shift;
  logic                          bits_valid;
  logic        [     BITS_W-1:0] bits;
  logic                          out_step;
  logic                          step_final;
  logic                          sat;
  logic                          first_pass;
  logic                          last_pass;

  assign first_pass = pass_kind == PASS_R5_FIRST;
  assign last_pass  = pass_kind == PASS_R5_LAST;

  aq_xf_sequencer #(
      .N1       (N1),
      .R5_DIGITS(R5_DIGITS)
  ) u_sequencer (
      .clk       (clk),
      .rst_n     (rst_n),
      .start     (ctl.start),
      .in_shift  (ctl.in_shift),
      .in_exp    (ctl.in_exp),
      .ready     (ctl.ready),
      .out_exp   (ctl.out_exp),
      .done      (ctl.done),
      .done_sat  (ctl.done_sat),
      .load      (load),
      .load_kind (load_kind),
      .load_digit(load_digit),
      .pass_kind (pass_kind),
      .pass_shift(pass_shift),
      .bits_valid(bits_valid),
      .bits      (bits),
      .out_step  (out_step),
      .out_final (step_final),
      .sat       (sat)
  );

  // ---------------------------------------------------------------------------
  // Point generation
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
  logic                            wr_step;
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
      .load_kind    (load_kind),
      .load_digit   (load_digit),
      .lane_valid   (in_lane.valid),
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

  // ---------------------------------------------------------------------------
  // Bank routing
  // ---------------------------------------------------------------------------
  logic [SIDE_W-1:0]              side;
  logic                           feed_valid;
  logic [SIDE_W-1:0]              feed_side;
  logic [ SLOTS-1:0][ DATA_W-1:0] feed_re;
  logic [ SLOTS-1:0][ DATA_W-1:0] feed_im;
  logic                           wr_final;
  logic [ SLOTS-1:0][ DATA_W-1:0] wr_re;
  logic [ SLOTS-1:0][ DATA_W-1:0] wr_im;
  logic                           step_valid;
  logic [ SLOTS-1:0][ DATA_W-1:0] step_re;
  logic [ SLOTS-1:0][ DATA_W-1:0] step_im;
  logic [ SLOTS-1:0]              ram_rd_en;
  logic [ SLOTS-1:0][INDEX_W-1:0] ram_rd_addr;
  logic [ SLOTS-1:0][ WORD_W-1:0] ram_rd_data;
  logic [ SLOTS-1:0]              ram_wr_en;
  logic [ SLOTS-1:0][INDEX_W-1:0] ram_wr_addr;
  logic [ SLOTS-1:0][ WORD_W-1:0] ram_wr_data;

  assign side = {rd_final, rd_unit_end, rd_p2_twiddle, rd_twiddle};

  aq_xf_bank_xbar #(
      .INDEX_W(INDEX_W),
      .SIDE_W (SIDE_W)
  ) u_xbar (
      .clk           (clk),
      .rst_n         (rst_n),
      .first_pass    (first_pass),
      .last_pass     (last_pass),
      .lane_valid    (in_lane.valid),
      .lane_re       (in_lane.re),
      .lane_im       (in_lane.im),
      .side_valid    (rd_side_valid),
      .side          (side),
      .lane_sel      (rd_lane_sel),
      .rd_valid      (rd_valid),
      .rd_enable     (rd_enable),
      .rd_bank       (rd_bank),
      .rd_address    (rd_address),
      .ram_rd_en     (ram_rd_en),
      .ram_rd_addr   (ram_rd_addr),
      .ram_rd_data   (ram_rd_data),
      .feed_valid    (feed_valid),
      .feed_side     (feed_side),
      .feed_re       (feed_re),
      .feed_im       (feed_im),
      .wr_step       (wr_step),
      .wr_final      (wr_final),
      .wr_re         (wr_re),
      .wr_im         (wr_im),
      .step_valid    (step_valid),
      .step_final    (step_final),
      .step_re       (step_re),
      .step_im       (step_im),
      .wr_valid      (wr_valid),
      .wr_enable     (wr_enable),
      .wr_bank       (wr_bank),
      .wr_address    (wr_address),
      .ram_wr_en     (ram_wr_en),
      .ram_wr_addr   (ram_wr_addr),
      .ram_wr_data   (ram_wr_data),
      .out_index     (out_index),
      .out_sel       (out_sel),
      .out_valid     (out_lane.valid),
      .out_lane_index(out_lane.index),
      .out_re        (out_lane.re),
      .out_im        (out_lane.im)
  );

  // ---------------------------------------------------------------------------
  // Working memory
  // ---------------------------------------------------------------------------
  for (genvar b = 0; b < SLOTS; b++) begin : gen_bank
    aq_ram_1r1w #(
        .DEPTH(DEPTH),
        .WIDTH(WORD_W)
    ) u_ram (
        .clk    (clk),
        .wr_en  (ram_wr_en[b]),
        .wr_addr(ram_wr_addr[b]),
        .wr_data(ram_wr_data[b]),
        .rd_en  (ram_rd_en[b]),
        .rd_addr(ram_rd_addr[b]),
        .rd_data(ram_rd_data[b])
    );
  end

  // ---------------------------------------------------------------------------
  // Kernels
  // ---------------------------------------------------------------------------
  logic                    feed_final;
  logic                    feed_unit_end;
  logic [1:0][P2_TW_W-1:0] feed_p2_twiddle;
  logic [3:0][   TW_W-1:0] feed_twiddle;

  assign {feed_final, feed_unit_end, feed_p2_twiddle, feed_twiddle} = feed_side;

  aq_xf_compute #(
      .N1       (N1),
      .R5_DIGITS(R5_DIGITS)
  ) u_compute (
      .clk          (clk),
      .rst_n        (rst_n),
      .pass_kind    (pass_kind),
      .pass_shift   (pass_shift),
      .in_valid     (feed_valid),
      .in_final     (feed_final),
      .in_unit_end  (feed_unit_end),
      .in_re        (feed_re),
      .in_im        (feed_im),
      .in_twiddle   (feed_twiddle),
      .in_p2_twiddle(feed_p2_twiddle),
      .wr_step      (wr_step),
      .wr_final     (wr_final),
      .wr_re        (wr_re),
      .wr_im        (wr_im),
      .sat          (sat)
  );

  // ---------------------------------------------------------------------------
  // Pass maximum
  // ---------------------------------------------------------------------------
  logic [SLOTS-1:0] max_enable;

  assign max_enable = (pass_kind == PASS_P8 || pass_kind == PASS_P16 || pass_kind == PASS_P2) ?
      SLOTS_QUAD : SLOTS_ALL;
  assign out_step = step_valid && last_pass;

  aq_xf_max u_max (
      .clk       (clk),
      .rst_n     (rst_n),
      .valid     (step_valid && !last_pass),
      .final_step(step_final),
      .enable    (max_enable),
      .data_re   (step_re),
      .data_im   (step_im),
      .bits_valid(bits_valid),
      .bits      (bits)
  );

endmodule
