// =============================================================================
// aq_xf_unit_harness.sv  Bit-exact checks of the multiplier and rounder
// =============================================================================

module aq_xf_unit_harness #(
    parameter int CYCLES = 200000
) (
    input  logic clk,
    output logic finished,
    output int   errors
);

  import aq_pkg::COEF_W;
  import aq_pkg::DATA_W;
  import aq_pkg::SHIFT_W;

  localparam int MUL_LATENCY = 3;
  localparam int ROUND_LATENCY = 2;
  localparam int MAX_REPORTS = 10;

  // Multiplier configurations as the kernels use them
  localparam int MUL_A_W = 28;
  localparam int MUL_A_DROP = 15;
  localparam int MUL_B_W = 20;
  localparam int MUL_B_DROP = 10;
  localparam int MUL_C_W = 22;
  localparam int MUL_C_DROP = 18;

  localparam int ROUND_A_W = 32;
  localparam int ROUND_A_FRAC = 7;
  localparam int ROUND_B_W = 29;
  localparam int ROUND_B_FRAC = 5;

  localparam int MUL_A_OUT = MUL_A_W + COEF_W - MUL_A_DROP;
  localparam int MUL_B_OUT = MUL_B_W + COEF_W - MUL_B_DROP;
  localparam int MUL_C_OUT = MUL_C_W + COEF_W - MUL_C_DROP;

  logic signed [COEF_W-1:0] coef;
  logic signed [MUL_A_W-1:0] data_a;
  logic signed [MUL_B_W-1:0] data_b;
  logic signed [MUL_C_W-1:0] data_c;
  logic signed [MUL_A_OUT-1:0] product_a;
  logic signed [MUL_B_OUT-1:0] product_b;
  logic signed [MUL_C_OUT-1:0] product_c;

  logic signed [ROUND_A_W-1:0] value_a;
  logic signed [ROUND_B_W-1:0] value_b;
  logic signed [SHIFT_W-1:0] shift;
  logic [DATA_W-1:0] rounded_a;
  logic [DATA_W-1:0] rounded_b;
  logic clip_a;
  logic clip_b;

  longint expected_a[MUL_LATENCY+1];
  longint expected_b[MUL_LATENCY+1];
  longint expected_c[MUL_LATENCY+1];
  longint expected_round_a[ROUND_LATENCY+1];
  longint expected_round_b[ROUND_LATENCY+1];
  bit expected_clip_a[ROUND_LATENCY+1];
  bit expected_clip_b[ROUND_LATENCY+1];

  longint unsigned state;
  int cycle;
  int ties;
  int clips;

  // ---------------------------------------------------------------------------
  // Units under test
  // ---------------------------------------------------------------------------
  aq_xf_mul #(
      .DATA_W(MUL_A_W),
      .DROP_W(MUL_A_DROP)
  ) u_mul_a (
      .clk        (clk),
      .in_data    (data_a),
      .in_coef    (coef),
      .out_product(product_a)
  );

  aq_xf_mul #(
      .DATA_W(MUL_B_W),
      .DROP_W(MUL_B_DROP)
  ) u_mul_b (
      .clk        (clk),
      .in_data    (data_b),
      .in_coef    (coef),
      .out_product(product_b)
  );

  aq_xf_mul #(
      .DATA_W(MUL_C_W),
      .DROP_W(MUL_C_DROP)
  ) u_mul_c (
      .clk        (clk),
      .in_data    (data_c),
      .in_coef    (coef),
      .out_product(product_c)
  );

  aq_xf_round #(
      .IN_W  (ROUND_A_W),
      .FRAC_W(ROUND_A_FRAC)
  ) u_round_a (
      .clk      (clk),
      .in_value (value_a),
      .in_shift (shift),
      .out_value(rounded_a),
      .out_clip (clip_a)
  );

  aq_xf_round #(
      .IN_W  (ROUND_B_W),
      .FRAC_W(ROUND_B_FRAC)
  ) u_round_b (
      .clk      (clk),
      .in_value (value_b),
      .in_shift (shift),
      .out_value(rounded_b),
      .out_clip (clip_b)
  );

  // ---------------------------------------------------------------------------
  // Reference arithmetic
  // ---------------------------------------------------------------------------
  function automatic longint unsigned next_random();
    state = state ^ (state << 13);
    state = state ^ (state >> 7);
    state = state ^ (state << 17);
    return state;
  endfunction

  // Uniform over the width, with one draw in eight at an extreme code
  function automatic longint random_signed(input int width);
    longint unsigned bits;
    longint value;
    bits  = next_random();
    value = longint'(bits >> (64 - width));
    if (value >= (64'sd1 <<< (width - 1))) value -= (64'sd1 <<< width);
    case (bits[2:0])
      3'd0: value = -(64'sd1 <<< (width - 1));
      3'd1: value = (64'sd1 <<< (width - 1)) - 1;
      default: ;
    endcase
    return value;
  endfunction

  function automatic longint product_reference(input longint a, input longint b, input int drop);
    return (a * b + (64'sd1 <<< (drop - 1))) >>> drop;
  endfunction

  // value / 2^(shift + frac), half to even, then clipped to DATA_W bits
  function automatic longint round_reference(input longint value, input int amount,
                                             output bit clip);
    longint result;
    longint remainder;
    longint half;
    longint limit;
    limit = (64'sd1 <<< (DATA_W - 1));
    if (amount <= 0) begin
      if (-amount >= DATA_W) result = (value > 0) ? limit : ((value < 0) ? -limit - 1 : 0);
      else result = value <<< (-amount);
    end else if (amount >= 62) begin
      result = 0;
    end else begin
      result    = value >>> amount;
      remainder = value - (result <<< amount);
      half      = 64'sd1 <<< (amount - 1);
      if (remainder > half || (remainder == half && result[0])) result++;
    end
    clip = (result > limit - 1) || (result < -limit);
    if (result > limit - 1) result = limit - 1;
    if (result < -limit) result = -limit;
    return result;
  endfunction

  function automatic void report(input string message);
    errors++;
    if (errors <= MAX_REPORTS) begin
      $display("ERROR units cycle %0d: %s", cycle, message);
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Stimulus and compare
  // ---------------------------------------------------------------------------
  initial begin
    longint a;
    longint b;
    longint c;
    longint w;
    longint v_a;
    longint v_b;
    int s;
    bit clip;

    state    = 64'h2545_F491_4F6C_DD1D;
    cycle    = 0;
    errors   = 0;
    ties     = 0;
    clips    = 0;
    finished = 1'b0;
    coef     = '0;
    data_a   = '0;
    data_b   = '0;
    data_c   = '0;
    value_a  = '0;
    value_b  = '0;
    shift    = '0;
    for (int i = 0; i <= MUL_LATENCY; i++) begin
      expected_a[i] = 0;
      expected_b[i] = 0;
      expected_c[i] = 0;
    end
    for (int i = 0; i <= ROUND_LATENCY; i++) begin
      expected_round_a[i] = 0;
      expected_round_b[i] = 0;
      expected_clip_a[i]  = 1'b0;
      expected_clip_b[i]  = 1'b0;
    end

    while (cycle < CYCLES) begin
      @(posedge clk);
      cycle++;

      if (cycle > MUL_LATENCY + 1) begin
        if (longint'(product_a) != expected_a[MUL_LATENCY]) begin
          report($sformatf("mul a %0d, expected %0d", product_a, expected_a[MUL_LATENCY]));
        end
        if (longint'(product_b) != expected_b[MUL_LATENCY]) begin
          report($sformatf("mul b %0d, expected %0d", product_b, expected_b[MUL_LATENCY]));
        end
        if (longint'(product_c) != expected_c[MUL_LATENCY]) begin
          report($sformatf("mul c %0d, expected %0d", product_c, expected_c[MUL_LATENCY]));
        end
      end
      if (cycle > ROUND_LATENCY + 1) begin
        if (longint'($signed(
                rounded_a
            )) != expected_round_a[ROUND_LATENCY] || clip_a != expected_clip_a[ROUND_LATENCY]) begin
          report($sformatf(
                 "round a %0d clip %0d, expected %0d clip %0d",
                 $signed(
                     rounded_a
                 ),
                 clip_a,
                 expected_round_a[ROUND_LATENCY],
                 expected_clip_a[ROUND_LATENCY]
                 ));
        end
        if (longint'($signed(
                rounded_b
            )) != expected_round_b[ROUND_LATENCY] || clip_b != expected_clip_b[ROUND_LATENCY]) begin
          report($sformatf(
                 "round b %0d clip %0d, expected %0d clip %0d",
                 $signed(
                     rounded_b
                 ),
                 clip_b,
                 expected_round_b[ROUND_LATENCY],
                 expected_clip_b[ROUND_LATENCY]
                 ));
        end
      end

      for (int i = MUL_LATENCY; i > 0; i--) begin
        expected_a[i] = expected_a[i-1];
        expected_b[i] = expected_b[i-1];
        expected_c[i] = expected_c[i-1];
      end
      for (int i = ROUND_LATENCY; i > 0; i--) begin
        expected_round_a[i] = expected_round_a[i-1];
        expected_round_b[i] = expected_round_b[i-1];
        expected_clip_a[i]  = expected_clip_a[i-1];
        expected_clip_b[i]  = expected_clip_b[i-1];
      end

      a = random_signed(MUL_A_W);
      b = random_signed(MUL_B_W);
      c = random_signed(MUL_C_W);
      w = random_signed(COEF_W);
      expected_a[0] = product_reference(a, w, MUL_A_DROP);
      expected_b[0] = product_reference(b, w, MUL_B_DROP);
      expected_c[0] = product_reference(c, w, MUL_C_DROP);
      data_a <= MUL_A_W'(a);
      data_b <= MUL_B_W'(b);
      data_c <= MUL_C_W'(c);
      coef   <= COEF_W'(w);

      // Shifts over the whole code range, values scaled so that every shift
      // sees both clipped and in-range results
      s   = int'(random_signed(SHIFT_W));
      v_a = random_signed(ROUND_A_W) >>> (next_random() % 32);
      v_b = random_signed(ROUND_B_W) >>> (next_random() % 29);
      // One value in four is moved onto an exact rounding tie
      if (next_random() % 4 == 0 && s + ROUND_A_FRAC > 0 && s + ROUND_A_FRAC < ROUND_A_W) begin
        v_a = ((v_a >>> (s + ROUND_A_FRAC)) <<< (s + ROUND_A_FRAC)) |
            (64'sd1 <<< (s + ROUND_A_FRAC - 1));
        ties++;
      end
      expected_round_a[0] = round_reference(v_a, s + ROUND_A_FRAC, clip);
      expected_clip_a[0]  = clip;
      clips += int'(clip);
      expected_round_b[0] = round_reference(v_b, s + ROUND_B_FRAC, clip);
      expected_clip_b[0]  = clip;
      value_a <= ROUND_A_W'(v_a);
      value_b <= ROUND_B_W'(v_b);
      shift   <= SHIFT_W'(s);
    end

    if (ties == 0 || clips == 0) begin
      report($sformatf("stimulus reached %0d ties and %0d clips", ties, clips));
    end
    $display("UNITS aq_xf_mul and aq_xf_round cycles=%0d ties=%0d clips=%0d errors=%0d", cycle,
             ties, clips, errors);
    finished = 1'b1;
  end

endmodule
