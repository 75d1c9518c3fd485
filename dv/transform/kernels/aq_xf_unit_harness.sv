// =============================================================================
// aq_xf_unit_harness.sv  Bit-exact checks of the rounder
// =============================================================================

module aq_xf_unit_harness #(
    parameter int CYCLES = 200000
) (
    input  logic clk,
    output logic finished,
    output int   errors
);

  import aq_pkg::DATA_W;
  import aq_pkg::SHIFT_W;

  localparam int ROUND_LATENCY = 2;
  localparam int MAX_REPORTS = 10;

  localparam int ROUND_A_W = 32;
  localparam int ROUND_A_FRAC = 7;
  localparam int ROUND_B_W = 29;
  localparam int ROUND_B_FRAC = 5;

  logic signed [ROUND_A_W-1:0] value_a;
  logic signed [ROUND_B_W-1:0] value_b;
  logic signed [SHIFT_W-1:0] shift;
  logic [DATA_W-1:0] rounded_a;
  logic [DATA_W-1:0] rounded_b;
  logic clip_a;
  logic clip_b;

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
    value_a  = '0;
    value_b  = '0;
    shift    = '0;
    for (int i = 0; i <= ROUND_LATENCY; i++) begin
      expected_round_a[i] = 0;
      expected_round_b[i] = 0;
      expected_clip_a[i]  = 1'b0;
      expected_clip_b[i]  = 1'b0;
    end

    while (cycle < CYCLES) begin
      @(posedge clk);
      cycle++;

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

      for (int i = ROUND_LATENCY; i > 0; i--) begin
        expected_round_a[i] = expected_round_a[i-1];
        expected_round_b[i] = expected_round_b[i-1];
        expected_clip_a[i]  = expected_clip_a[i-1];
        expected_clip_b[i]  = expected_clip_b[i-1];
      end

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
    $display("UNITS aq_xf_round cycles=%0d ties=%0d clips=%0d errors=%0d", cycle, ties, clips,
             errors);
    finished = 1'b1;
  end

endmodule
