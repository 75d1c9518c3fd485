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

    // lane beat a clock ahead of its register, for the bank read
    input logic               read_valid,
    input logic [INDEX_W-1:0] read_index,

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
  localparam int STAGES = 7;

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
  // Stages 1 and 2 form the power, 3 and 4 align it. The bank address and
  // enable registers load from the arriving beat beside the power operands,
  // so the banks are read in stage 0, the word is selected in stage 1 and
  // registered for stage 2, where it meets the power. Stage 5 adds, 6
  // saturates and 7 writes back.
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
  // Power, stages 1 and 2
  // ---------------------------------------------------------------------------
  // The sum is at most 2^39, so the 40-bit result is exact as an unsigned word
  logic [SQUARE_W-1:0] power;

  aq_mul #(
      .A_W   (DATA_W),
      .B_W   (DATA_W),
      .TERMS (2),
      .DROP_W(0),
      .OUT_W (SQUARE_W)
  ) u_power (
      .clk            (clk),
      .in_a           ({in_im, in_re}),
      .in_b           ({in_im, in_re}),
      .in_bypass      (1'b0),
      .in_bypass_value('0),
      .out_product    (power)
  );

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
          read_enable[BANK] <= read_valid && !first && slot_select[slot] && group_match(
              read_index, group
          );
          write_enable[BANK] <= valid[6] && !last && slot_select[slot] && group_match(
              index[6], group
          );
        end
      end

      (* keep *)
      always_ff @(posedge clk) begin
        read_address  <= ADDR_W'(read_index[WORD_W-1:0]);
        write_address <= ADDR_W'(index[6][WORD_W-1:0]);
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
      saturated <= valid[5] && sum[ACC_W];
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
      out_valid <= valid[6] && last;
    end
  end

  (* keep *)
  always_ff @(posedge clk) begin
    out_index <= index[6];
    out_value <= total;
  end

endmodule
