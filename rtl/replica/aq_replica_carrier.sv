// =============================================================================
// aq_replica_carrier.sv  Carrier NCO and wipe-off of one data lane
// =============================================================================

module aq_replica_carrier
  import aq_pkg::*;
#(
    parameter bit WIDEBAND = 1'b0
) (
    input logic clk,
    input logic rst_n,

    // lane start
    input logic                                             init,
    input logic [                              PHASE_W-1:0] start_phase,
    input logic [$clog2(samples_per_word_of(WIDEBAND))-1:0] start_sample,
    input logic [                              PHASE_W-1:0] frequency,

    // beat
    input  logic                  advance,
    input  logic [AXI_DATA_W-1:0] head_word,
    output logic                  word_done,

    // wiped-off sample, five clocks after its advance
    output logic signed [DATA_W-1:0] out_re,
    output logic signed [DATA_W-1:0] out_im
);

  localparam int SAMPLES_PER_WORD = samples_per_word_of(WIDEBAND);
  localparam int SAMPLE_BITS = sample_bits_of(WIDEBAND);
  localparam int SAMPLE_INDEX_W = $clog2(SAMPLES_PER_WORD);
  localparam logic [SAMPLE_INDEX_W-1:0] LAST_SAMPLE = SAMPLE_INDEX_W'(SAMPLES_PER_WORD - 1);

  // Sample components carry one bit more than the 4-bit input, so that the
  // quadrant sign can negate -8
  localparam int PART_W = 5;
  localparam int TABLE_W = 15;
  localparam int TABLE_INDEX_W = 10;

  // ---------------------------------------------------------------------------
  // Phase and sample position
  // ---------------------------------------------------------------------------
  // The phase starts half a table step ahead, so its top bits are the
  // rounded table index. It is held as two halves, and the carry out of the
  // low half reaches the high half one advance later, which keeps a 32-bit
  // add off the frequency path. The table index adds the pending carry back.
  localparam int HALF_W = PHASE_W / 2;
  localparam int INDEX_LOW = PHASE_W - TABLE_INDEX_W - HALF_W;

  logic [        HALF_W-1:0] phase_high;
  logic [        HALF_W-1:0] phase_low;
  logic                      phase_carry;
  logic [ TABLE_INDEX_W-1:0] phase_index;
  logic [SAMPLE_INDEX_W-1:0] sample_index;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      phase_high   <= '0;
      phase_low    <= '0;
      phase_carry  <= 1'b0;
      sample_index <= '0;
    end else if (init) begin
      phase_high   <= start_phase[PHASE_W-1:HALF_W];
      phase_low    <= start_phase[HALF_W-1:0];
      phase_carry  <= 1'b0;
      sample_index <= start_sample;
    end else if (advance) begin
      {phase_carry, phase_low} <= {1'b0, phase_low} + {1'b0, frequency[HALF_W-1:0]};
      phase_high <= phase_high + frequency[PHASE_W-1:HALF_W] + HALF_W'(phase_carry);
      sample_index <= sample_index + 1'b1;
    end
  end

  assign phase_index = phase_high[HALF_W-1:INDEX_LOW] +
      TABLE_INDEX_W'(phase_carry && (&phase_high[INDEX_LOW-1:0]));

  assign word_done = (sample_index == LAST_SAMPLE);

  // ---------------------------------------------------------------------------
  // Sample decode
  // ---------------------------------------------------------------------------
  logic        [SAMPLE_BITS-1:0] sample;
  logic signed [     PART_W-1:0] sample_i;
  logic signed [     PART_W-1:0] sample_q;

  assign sample = head_word[sample_index*SAMPLE_BITS+:SAMPLE_BITS];

  if (WIDEBAND) begin : gen_complex
    assign sample_i = PART_W'($signed(sample[3:0]));
    assign sample_q = PART_W'($signed(sample[SAMPLE_BITS-1:4]));
  end else begin : gen_real
    // bit 1 sign, bit 0 magnitude 3
    assign sample_i = sample[1] ? (sample[0] ? -PART_W'(3) : -PART_W'(1)) :
        (sample[0] ? PART_W'(3) : PART_W'(1));
    assign sample_q = '0;
  end

  // ---------------------------------------------------------------------------
  // Table lookup
  // ---------------------------------------------------------------------------
  logic signed [ PART_W-1:0] stage0_i;
  logic signed [ PART_W-1:0] stage0_q;
  logic        [        1:0] stage0_quadrant;
  logic        [        7:0] stage0_fine;
  logic signed [ PART_W-1:0] stage1_i;
  logic signed [ PART_W-1:0] stage1_q;
  logic        [        1:0] stage1_quadrant;
  logic        [TABLE_W-1:0] table_near;
  logic        [TABLE_W-1:0] table_far;

  always_ff @(posedge clk) begin
    stage0_i        <= sample_i;
    stage0_q        <= sample_q;
    stage0_quadrant <= phase_index[TABLE_INDEX_W-1-:2];
    stage0_fine     <= phase_index[TABLE_INDEX_W-3:0];
    stage1_i        <= stage0_i;
    stage1_q        <= stage0_q;
    stage1_quadrant <= stage0_quadrant;
  end

  // cos of the fine angle r, and cos(pi/2 - r) = sin r
  aq_replica_sine #(
      .SHIFTED(1'b0)
  ) u_near (
      .clk  (clk),
      .index(stage0_fine),
      .value(table_near)
  );

  aq_replica_sine #(
      .SHIFTED(1'b1)
  ) u_far (
      .clk  (clk),
      .index(~stage0_fine),
      .value(table_far)
  );

  // ---------------------------------------------------------------------------
  // Quadrant fold
  // ---------------------------------------------------------------------------
  // cos = +near, -far, -near, +far and sin = +far, +near, -far, -near in
  // quadrants 0 to 3. The signs go onto the samples, which are narrower.
  logic                     cos_negative;
  logic                     sin_negative;
  logic signed [PART_W-1:0] stage2_i_cos;
  logic signed [PART_W-1:0] stage2_q_cos;
  logic signed [PART_W-1:0] stage2_i_sin;
  logic signed [PART_W-1:0] stage2_q_sin;
  logic signed [ TABLE_W:0] stage2_cos;
  logic signed [ TABLE_W:0] stage2_sin;

  assign cos_negative = stage1_quadrant[1] ^ stage1_quadrant[0];
  assign sin_negative = stage1_quadrant[1];

  always_ff @(posedge clk) begin
    stage2_i_cos <= cos_negative ? -stage1_i : stage1_i;
    stage2_q_cos <= cos_negative ? -stage1_q : stage1_q;
    stage2_i_sin <= sin_negative ? -stage1_i : stage1_i;
    stage2_q_sin <= sin_negative ? -stage1_q : stage1_q;
    stage2_cos   <= $signed({1'b0, stage1_quadrant[0] ? table_far : table_near});
    stage2_sin   <= $signed({1'b0, stage1_quadrant[0] ? table_near : table_far});
  end

  // ---------------------------------------------------------------------------
  // Wipe-off multiply
  // ---------------------------------------------------------------------------
  // (I + jQ)(cos - j sin) = (I cos + Q sin) + j (Q cos - I sin)
  logic [1:0][ TABLE_W:0] re_table;
  logic [1:0][PART_W-1:0] re_sample;
  logic [1:0][ TABLE_W:0] im_table;
  logic [1:0][PART_W-1:0] im_sample;

  assign re_table[0]  = stage2_cos;
  assign re_sample[0] = stage2_i_cos;
  assign re_table[1]  = stage2_sin;
  assign re_sample[1] = stage2_q_sin;
  assign im_table[0]  = stage2_cos;
  assign im_sample[0] = stage2_q_cos;
  assign im_table[1]  = stage2_sin;
  assign im_sample[1] = stage2_i_sin;

  // |I + jQ| <= 8 sqrt(2) and the table radius is below 32,769, so both sums
  // stay within 20 bits
  aq_mul #(
      .A_W   (TABLE_W + 1),
      .B_W   (PART_W),
      .TERMS (2),
      .NEGATE(2'b00),
      .DROP_W(0),
      .OUT_W (DATA_W)
  ) u_wipe_re (
      .clk            (clk),
      .in_a           (re_table),
      .in_b           (re_sample),
      .in_bypass      (1'b0),
      .in_bypass_value('0),
      .out_product    (out_re)
  );

  aq_mul #(
      .A_W   (TABLE_W + 1),
      .B_W   (PART_W),
      .TERMS (2),
      .NEGATE(2'b10),
      .DROP_W(0),
      .OUT_W (DATA_W)
  ) u_wipe_im (
      .clk            (clk),
      .in_a           (im_table),
      .in_b           (im_sample),
      .in_bypass      (1'b0),
      .in_bypass_value('0),
      .out_product    (out_im)
  );

endmodule
