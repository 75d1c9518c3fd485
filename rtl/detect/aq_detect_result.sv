// =============================================================================
// aq_detect_result.sv  Job result in record format
// =============================================================================

module aq_detect_result
  import aq_pkg::*;
#(
    parameter int POINTS  = 5000,
    parameter int VALUE_W = 30,
    parameter int XEXP_W  = 12,
    parameter int FLOOR_W = 49
) (
    input logic clk,
    input logic rst_n,
    input logic clear,
    input logic start,

    // job best and floor sum, held from start to done
    input logic                      best_valid,
    input logic        [VALUE_W-1:0] best_value,
    input logic signed [ XEXP_W-1:0] best_exp,
    input logic        [VALUE_W-1:0] second_value,
    input logic        [FLOOR_W-1:0] floor_sum,
    input logic signed [ XEXP_W-1:0] floor_exp,
    input logic        [RATIO_W-1:0] ratio,

    output logic                      done,
    output logic                      busy,
    output logic signed [  EXP_W-1:0] power_exp,
    output logic        [POWER_W-1:0] peak_mant,
    output logic        [POWER_W-1:0] second_mant,
    output logic        [POWER_W-1:0] floor_mant,
    output logic                      detected,
    output logic                      zero_power,
    output logic                      clipped
);

  // ---------------------------------------------------------------------------
  // Floor reciprocal
  // ---------------------------------------------------------------------------
  // floor = sum / (CELLS x POINTS). The sum is cut to FLOOR_NORM_W bits and
  // multiplied by RECIPROCAL = round(2^RECIP_SHIFT / (CELLS x POINTS)), which
  // has its top bit set.
  localparam int FLOOR_NORM_W = 24;
  localparam int RECIP_W = 18;
  localparam longint DIVISOR = longint'(CELLS) * longint'(POINTS);
  localparam int RECIP_SHIFT = RECIP_W - 1 + $clog2(DIVISOR);
  localparam longint RECIPROCAL = ((64'd1 << RECIP_SHIFT) + DIVISOR / 2) / DIVISOR;
  localparam int PRODUCT_W = FLOOR_NORM_W + RECIP_W;

  localparam int DELTA_W = XEXP_W + 1;
  localparam int LEAD_PEAK_W = $clog2(VALUE_W + 1);
  localparam int LEAD_FLOOR_W = $clog2(FLOOR_W + 1);
  localparam int RATIO_PRODUCT_W = RATIO_W + POWER_W;
  localparam int HALF_W = RATIO_PRODUCT_W / 2;
  localparam int RECORD_TOP = POWER_W - 1;
  localparam logic signed [DELTA_W-1:0] EXP_HIGH = DELTA_W'((1 << (EXP_W - 1)) - 1);
  localparam logic signed [DELTA_W-1:0] EXP_LOW = -DELTA_W'(1 << (EXP_W - 1));

  if (RECIPROCAL < (64'd1 << (RECIP_W - 1)) || RECIPROCAL >= (64'd1 << RECIP_W)) begin : gen_recip
    $error("aq_detect_result: reciprocal out of range");
  end

  if (FLOOR_W < FLOOR_NORM_W) begin : gen_floor
    $error("aq_detect_result: floor sum narrower than its normalised form");
  end

  function automatic logic [LEAD_PEAK_W-1:0] peak_lead(input logic [VALUE_W-1:0] value);
    peak_lead = LEAD_PEAK_W'(VALUE_W);
    for (int bit_index = 0; bit_index < VALUE_W; bit_index++) begin
      if (value[bit_index]) peak_lead = LEAD_PEAK_W'(VALUE_W - 1 - bit_index);
    end
  endfunction

  function automatic logic [LEAD_FLOOR_W-1:0] floor_lead(input logic [FLOOR_W-1:0] value);
    floor_lead = LEAD_FLOOR_W'(FLOOR_W);
    for (int bit_index = 0; bit_index < FLOOR_W; bit_index++) begin
      if (value[bit_index]) floor_lead = LEAD_FLOOR_W'(FLOOR_W - 1 - bit_index);
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Step tokens
  // ---------------------------------------------------------------------------
  localparam int STEPS = 13;

  logic [STEPS:1] step;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      step <= '0;
    end else begin
      step <= {step[STEPS-1:1], start};
    end
  end

  assign done = step[STEPS];
  assign busy = |step;

  // ---------------------------------------------------------------------------
  // Leading bits and record exponent
  // ---------------------------------------------------------------------------
  logic        [ LEAD_PEAK_W-1:0] lead_peak;
  logic        [LEAD_FLOOR_W-1:0] lead_floor;
  logic                           zero;
  logic signed [     DELTA_W-1:0] exp_natural;
  logic        [FLOOR_NORM_W-1:0] floor_norm;
  logic signed [     DELTA_W-1:0] floor_norm_exp;
  logic signed [     DELTA_W-1:0] exp_record;
  logic                           exp_over;
  // Bits below the normalised floor are dropped on purpose
  /* verilator lint_off UNUSEDSIGNAL */
  logic        [     FLOOR_W-1:0] floor_shifted;
  /* verilator lint_on UNUSEDSIGNAL */

  assign floor_shifted = floor_sum << lead_floor;

  always_ff @(posedge clk) begin
    if (step[1]) begin
      lead_peak  <= peak_lead(best_value);
      lead_floor <= floor_lead(floor_sum);
      zero       <= !best_valid || best_value == '0;
    end
    if (step[2]) begin
      exp_natural <= DELTA_W'(best_exp) + DELTA_W'(VALUE_W - 1 - RECORD_TOP) - DELTA_W'(lead_peak);
      floor_norm <= floor_shifted[FLOOR_W-1-:FLOOR_NORM_W];
      floor_norm_exp <= DELTA_W'(floor_exp) + DELTA_W'(FLOOR_W - FLOOR_NORM_W) -
          DELTA_W'(lead_floor);
    end
    if (step[3]) begin
      exp_over <= exp_natural > EXP_HIGH;
      if (exp_natural > EXP_HIGH) exp_record <= EXP_HIGH;
      else if (exp_natural < EXP_LOW) exp_record <= EXP_LOW;
      else exp_record <= exp_natural;
    end
  end

  // ---------------------------------------------------------------------------
  // Floor product
  // ---------------------------------------------------------------------------
  // Both factors are positive, so the two sign bits of the product stay zero
  /* verilator lint_off UNUSEDSIGNAL */
  logic [PRODUCT_W+1:0] floor_product;
  /* verilator lint_on UNUSEDSIGNAL */

  aq_mul #(
      .A_W  (FLOOR_NORM_W + 1),
      .B_W  (RECIP_W + 1),
      .TERMS(1)
  ) u_floor_mult (
      .clk            (clk),
      .in_a           ({1'b0, floor_norm}),
      .in_b           ((RECIP_W + 1)'(RECIPROCAL)),
      .in_bypass      (1'b0),
      .in_bypass_value('0),
      .out_product    (floor_product)
  );

  // ---------------------------------------------------------------------------
  // Mantissas at the record exponent
  // ---------------------------------------------------------------------------
  logic signed [DELTA_W-1:0] peak_shift;
  logic signed [DELTA_W-1:0] floor_shift;
  logic        [POWER_W-1:0] peak_scaled;
  logic        [POWER_W-1:0] second_scaled;
  logic        [POWER_W-1:0] floor_scaled;
  logic                      peak_clipped;
  logic                      second_clipped;
  logic                      floor_clipped;

  assign peak_shift  = DELTA_W'(best_exp) - exp_record;
  assign floor_shift = floor_norm_exp - DELTA_W'(RECIP_SHIFT) - exp_record;

  // Peak and second start at step 4, the floor at step 5 when its product is ready
  aq_detect_scale #(
      .IN_W   (VALUE_W),
      .DELTA_W(DELTA_W)
  ) u_peak_scale (
      .clk    (clk),
      .value  (best_value),
      .shift  (peak_shift),
      .mant   (peak_scaled),
      .clipped(peak_clipped)
  );

  aq_detect_scale #(
      .IN_W   (VALUE_W),
      .DELTA_W(DELTA_W)
  ) u_second_scale (
      .clk    (clk),
      .value  (second_value),
      .shift  (peak_shift),
      .mant   (second_scaled),
      .clipped(second_clipped)
  );

  aq_detect_scale #(
      .IN_W   (PRODUCT_W),
      .DELTA_W(DELTA_W)
  ) u_floor_scale (
      .clk    (clk),
      .value  (floor_product[PRODUCT_W-1:0]),
      .shift  (floor_shift),
      .mant   (floor_scaled),
      .clipped(floor_clipped)
  );

  // ---------------------------------------------------------------------------
  // Ratio test
  // ---------------------------------------------------------------------------
  // detected = floor > 0 and peak x 256 > ratio x floor, both at the record
  // exponent. The wide compare is split into halves over two stages.

  // Both factors are positive, so the two sign bits of the product stay zero
  /* verilator lint_off UNUSEDSIGNAL */
  logic [       RATIO_PRODUCT_W+1:0] ratio_product;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [       RATIO_PRODUCT_W-1:0] threshold;
  logic [       RATIO_PRODUCT_W-1:0] peak_scaled_up;
  logic [               POWER_W-1:0] peak_held;
  logic [               POWER_W-1:0] second_held;
  logic [               POWER_W-1:0] floor_held;
  logic                              clip_held;
  logic                              high_greater;
  logic                              high_equal;
  logic                              low_greater;
  logic [RATIO_PRODUCT_W-HALF_W-1:0] peak_high;
  logic [RATIO_PRODUCT_W-HALF_W-1:0] threshold_high;

  assign threshold      = ratio_product[RATIO_PRODUCT_W-1:0];
  assign peak_scaled_up = RATIO_PRODUCT_W'({peak_held, 8'h00});
  assign peak_high      = peak_scaled_up[RATIO_PRODUCT_W-1:HALF_W];
  assign threshold_high = threshold[RATIO_PRODUCT_W-1:HALF_W];

  aq_mul #(
      .A_W  (POWER_W + 1),
      .B_W  (RATIO_W + 1),
      .TERMS(1)
  ) u_ratio_mult (
      .clk            (clk),
      .in_a           ({1'b0, floor_held}),
      .in_b           ({1'b0, ratio}),
      .in_bypass      (1'b0),
      .in_bypass_value('0),
      .out_product    (ratio_product)
  );

  always_ff @(posedge clk) begin
    if (step[7]) begin
      peak_held   <= peak_scaled;
      second_held <= second_scaled;
      clip_held   <= exp_over || peak_clipped || second_clipped;
    end
    if (step[8]) begin
      floor_held <= floor_scaled;
      clip_held  <= clip_held || floor_clipped;
    end
    if (step[11]) begin
      high_greater <= peak_high > threshold_high;
      high_equal   <= peak_high == threshold_high;
      low_greater  <= peak_scaled_up[HALF_W-1:0] > threshold[HALF_W-1:0];
    end
  end

  // ---------------------------------------------------------------------------
  // Record
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      power_exp   <= '0;
      peak_mant   <= '0;
      second_mant <= '0;
      floor_mant  <= '0;
      detected    <= 1'b0;
      zero_power  <= 1'b0;
      clipped     <= 1'b0;
    end else if (step[12]) begin
      zero_power <= zero;
      if (zero) begin
        power_exp   <= '0;
        peak_mant   <= '0;
        second_mant <= '0;
        floor_mant  <= '0;
        detected    <= 1'b0;
        clipped     <= 1'b0;
      end else begin
        power_exp   <= EXP_W'(exp_record);
        peak_mant   <= peak_held;
        second_mant <= second_held;
        floor_mant  <= floor_held;
        detected    <= floor_held != '0 && (high_greater || (high_equal && low_greater));
        clipped     <= clip_held;
      end
    end
  end

endmodule
