// =============================================================================
// aq_detect_lane.sv  Power and accumulator update for one lane
// =============================================================================

module aq_detect_lane
  import aq_pkg::*;
#(
    parameter  int BEATS    = 1000,
    parameter  int SLOTS    = 7,
    parameter  int ACC_W    = 30,
    parameter  int AMOUNT_W = 6,
    localparam int INDEX_W  = $clog2(BEATS)
) (
    input logic clk,
    input logic rst_n,
    input logic flush,

    // block settings, held while the block streams
    input logic [   SLOTS-1:0] slot_select,
    input logic                first,
    input logic                last,
    input logic [AMOUNT_W-1:0] power_shift,
    input logic [AMOUNT_W-1:0] acc_shift,

    // registered lane beat
    input logic                      in_valid,
    input logic        [INDEX_W-1:0] in_index,
    input logic signed [ DATA_W-1:0] in_re,
    input logic signed [ DATA_W-1:0] in_im,

    // final values of a last block
    output logic               out_valid,
    output logic [INDEX_W-1:0] out_index,
    output logic [  ACC_W-1:0] out_value,
    output logic               saturated,
    output logic               busy
);

  localparam int SQUARE_W = 2 * DATA_W;
  localparam int STAGES = 9;

  // x = high 2^LOW_W + low, with the low part unsigned, so that
  // x^2 = high^2 2^(2 LOW_W) + high low 2^(LOW_W + 1) + low^2.
  localparam int LOW_W = DATA_W / 2;
  localparam int HIGH_W = DATA_W - LOW_W;
  localparam int OUTER_W = 2 * HIGH_W - 1;
  localparam int INNER_W = 2 * LOW_W;
  localparam int CROSS_W = HIGH_W + LOW_W;
  localparam int CROSS_SHIFT = LOW_W + 1;
  localparam int SPLIT = 2 * LOW_W;
  localparam int CROSS_LOW_W = SPLIT - CROSS_SHIFT;
  localparam int LOW_PART_W = INNER_W + 2;
  localparam int HIGH_PART_W = SQUARE_W - SPLIT + 1;

  // Each bank holds up to 1,024 words of one accumulator slot, eight register
  // file macros on ASAP7, so that one address register drives few macros
  localparam int GROUP_W = 10;
  localparam int GROUP_WORDS = 1 << GROUP_W;
  localparam int GROUPS = (BEATS + GROUP_WORDS - 1) / GROUP_WORDS;
  localparam int BANKS = SLOTS * GROUPS;
  localparam int WORD_W = (INDEX_W < GROUP_W) ? INDEX_W : GROUP_W;

  function automatic int bank_depth(input int group);
    return (BEATS - group * GROUP_WORDS < GROUP_WORDS) ? BEATS - group * GROUP_WORDS : GROUP_WORDS;
  endfunction

  function automatic logic group_match(input logic [INDEX_W-1:0] beat_index, input int group);
    if (GROUPS == 1) return 1'b1;
    return (int'(beat_index) >> WORD_W) == group;
  endfunction

  // ---------------------------------------------------------------------------
  // Control pipeline
  // ---------------------------------------------------------------------------
  // Stages 1 to 4 form the power, 5 and 6 align it. The banks are read in
  // stage 2, the word is selected in stage 3 and registered for stage 4, and
  // aligned in 5 and 6. Stage 7 adds, 8 saturates and 9 writes back.
  //
  // Every lane keeps its own copy of the control and index registers. The
  // keep attribute stops synthesis from merging the identical copies of the
  // five lanes into registers with a fanout of hundreds.
  logic [  STAGES:1]              valid;
  logic [STAGES-1:1][INDEX_W-1:0] index;

  (* keep *)
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      valid <= '0;
    end else begin
      valid <= {valid[STAGES-1:1], in_valid};
    end
  end

  (* keep *)
  always_ff @(posedge clk) begin
    index <= {index[STAGES-2:1], in_index};
  end

  assign busy = |valid;

  // ---------------------------------------------------------------------------
  // Power, stage 1: partial products
  // ---------------------------------------------------------------------------
  logic signed [ HIGH_W-1:0] re_high;
  logic signed [    LOW_W:0] re_low;
  logic signed [ HIGH_W-1:0] im_high;
  logic signed [    LOW_W:0] im_low;
  logic        [OUTER_W-1:0] re_outer;
  logic        [INNER_W-1:0] re_inner;
  logic signed [CROSS_W-1:0] re_cross;
  logic        [OUTER_W-1:0] im_outer;
  logic        [INNER_W-1:0] im_inner;
  logic signed [CROSS_W-1:0] im_cross;

  assign re_high = in_re[DATA_W-1:LOW_W];
  assign re_low  = {1'b0, in_re[LOW_W-1:0]};
  assign im_high = in_im[DATA_W-1:LOW_W];
  assign im_low  = {1'b0, in_im[LOW_W-1:0]};

  // The square of the high part is at most 2^(2 HIGH_W - 2), so it is kept
  // without a sign bit
  always_ff @(posedge clk) begin
    re_outer <= OUTER_W'(OUTER_W'(re_high) * OUTER_W'(re_high));
    re_inner <= INNER_W'(in_re[LOW_W-1:0]) * INNER_W'(in_re[LOW_W-1:0]);
    re_cross <= CROSS_W'(re_high) * CROSS_W'(re_low);
    im_outer <= OUTER_W'(OUTER_W'(im_high) * OUTER_W'(im_high));
    im_inner <= INNER_W'(in_im[LOW_W-1:0]) * INNER_W'(in_im[LOW_W-1:0]);
    im_cross <= CROSS_W'(im_high) * CROSS_W'(im_low);
  end

  // ---------------------------------------------------------------------------
  // Power, stage 2: sums of like terms
  // ---------------------------------------------------------------------------
  logic        [OUTER_W:0] outer_sum;
  logic        [INNER_W:0] inner_sum;
  logic signed [CROSS_W:0] cross_sum;

  always_ff @(posedge clk) begin
    outer_sum <= (OUTER_W + 1)'(re_outer) + (OUTER_W + 1)'(im_outer);
    inner_sum <= (INNER_W + 1)'(re_inner) + (INNER_W + 1)'(im_inner);
    cross_sum <= (CROSS_W + 1)'(re_cross) + (CROSS_W + 1)'(im_cross);
  end

  // ---------------------------------------------------------------------------
  // Power, stage 3: low and high parts
  // ---------------------------------------------------------------------------
  // The cross sum is cut at bit SPLIT of the power. The high part can be
  // slightly negative until the carry of the low part is added, so it is
  // taken modulo 2^HIGH_PART_W.
  logic [ LOW_PART_W-1:0] low_part;
  logic [HIGH_PART_W-1:0] high_part;
  logic [HIGH_PART_W-1:0] cross_high;
  logic [ LOW_PART_W-1:0] cross_low;

  assign cross_high = HIGH_PART_W'(cross_sum >>> CROSS_LOW_W);
  assign cross_low  = LOW_PART_W'({cross_sum[CROSS_LOW_W-1:0], {CROSS_SHIFT{1'b0}}});

  always_ff @(posedge clk) begin
    low_part  <= LOW_PART_W'(inner_sum) + cross_low;
    high_part <= HIGH_PART_W'(outer_sum) + cross_high;
  end

  // ---------------------------------------------------------------------------
  // Power, stage 4: carry into the high part
  // ---------------------------------------------------------------------------
  logic [SQUARE_W-SPLIT-1:0] high_total;
  logic [      SQUARE_W-1:0] power;

  assign high_total = (SQUARE_W - SPLIT)'(high_part + HIGH_PART_W'(low_part[LOW_PART_W-1:SPLIT]));

  always_ff @(posedge clk) begin
    power <= {high_total, low_part[SPLIT-1:0]};
  end

  // ---------------------------------------------------------------------------
  // Accumulator banks
  // ---------------------------------------------------------------------------
  logic [BANKS-1:0]            read_enable;
  logic [BANKS-1:0]            read_hit;
  logic [BANKS-1:0][ACC_W-1:0] read_data;
  logic [BANKS-1:0]            write_enable;
  logic [ACC_W-1:0]            total;
  logic [ACC_W-1:0]            stored;
  logic [ACC_W-1:0]            stored_next;

  for (genvar slot = 0; slot < SLOTS; slot++) begin : gen_slot
    for (genvar group = 0; group < GROUPS; group++) begin : gen_group
      localparam int BANK = slot * GROUPS + group;
      localparam int DEPTH = bank_depth(group);
      localparam int ADDR_W = $clog2(DEPTH);

      logic [ADDR_W-1:0] read_address;
      logic [ADDR_W-1:0] write_address;
      logic [ ACC_W-1:0] write_data;

      (* keep *)
      always_ff @(posedge clk) begin
        if (!rst_n || flush) begin
          read_enable[BANK]  <= 1'b0;
          write_enable[BANK] <= 1'b0;
        end else begin
          read_enable[BANK] <= valid[1] && !first && slot_select[slot] && group_match(
              index[1], group
          );
          write_enable[BANK] <= valid[8] && !last && slot_select[slot] && group_match(
              index[8], group
          );
        end
      end

      (* keep *)
      always_ff @(posedge clk) begin
        read_address  <= ADDR_W'(index[1][WORD_W-1:0]);
        write_address <= ADDR_W'(index[8][WORD_W-1:0]);
        write_data    <= total;
      end

      aq_ram_1r1w #(
          .DEPTH(DEPTH),
          .WIDTH(ACC_W)
      ) u_bank (
          .clk    (clk),
          .wr_en  (write_enable[BANK]),
          .wr_addr(write_address),
          .wr_data(write_data),
          .rd_en  (read_enable[BANK]),
          .rd_addr(read_address),
          .rd_data(read_data[BANK])
      );
    end
  end

  // A first block reads nothing, so its stored word is zero
  always_comb begin
    stored_next = '0;
    for (int bank = 0; bank < BANKS; bank++) begin
      if (read_hit[bank]) stored_next |= read_data[bank];
    end
  end

  (* keep *)
  always_ff @(posedge clk) begin
    read_hit <= read_enable;
  end

  always_ff @(posedge clk) begin
    stored <= stored_next;
  end

  // ---------------------------------------------------------------------------
  // Exponent alignment
  // ---------------------------------------------------------------------------
  logic [AMOUNT_W-1:0] power_amount;
  logic [AMOUNT_W-1:0] acc_amount;
  logic [   ACC_W-1:0] power_aligned;
  logic [   ACC_W-1:0] stored_aligned;

  (* keep *)
  always_ff @(posedge clk) begin
    power_amount <= power_shift;
    acc_amount   <= acc_shift;
  end

  aq_detect_rshift #(
      .IN_W    (SQUARE_W),
      .OUT_W   (ACC_W),
      .AMOUNT_W(AMOUNT_W)
  ) u_power_align (
      .clk    (clk),
      .value  (power),
      .amount (power_amount),
      .rounded(power_aligned)
  );

  aq_detect_rshift #(
      .IN_W    (ACC_W),
      .OUT_W   (ACC_W),
      .AMOUNT_W(AMOUNT_W)
  ) u_stored_align (
      .clk    (clk),
      .value  (stored),
      .amount (acc_amount),
      .rounded(stored_aligned)
  );

  // ---------------------------------------------------------------------------
  // Add and saturate
  // ---------------------------------------------------------------------------
  logic [ACC_W:0] sum;

  always_ff @(posedge clk) begin
    sum   <= (ACC_W + 1)'(stored_aligned) + (ACC_W + 1)'(power_aligned);
    total <= sum[ACC_W] ? {ACC_W{1'b1}} : sum[ACC_W-1:0];
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      saturated <= 1'b0;
    end else begin
      saturated <= valid[7] && sum[ACC_W];
    end
  end

  // ---------------------------------------------------------------------------
  // Final values
  // ---------------------------------------------------------------------------
  // Registered apart from the bank write data, for the list and the cell sum
  (* keep *)
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      out_valid <= 1'b0;
    end else begin
      out_valid <= valid[8] && last;
    end
  end

  (* keep *)
  always_ff @(posedge clk) begin
    out_index <= index[8];
    out_value <= total;
  end

endmodule
