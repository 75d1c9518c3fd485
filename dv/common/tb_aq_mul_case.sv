// =============================================================================
// tb_aq_mul_case.sv  One aq_mul shape against a product model
// =============================================================================

module tb_aq_mul_case #(
    parameter string       NAME        = "shape",
    parameter int          A_W         = 16,
    parameter int          B_W         = 16,
    parameter int          TERMS       = 1,
    parameter logic  [1:0] NEGATE_BITS = 2'b00,
    parameter int          DROP_W      = 0,
    parameter int          OUT_W       = 32,
    parameter bit          SQUARE      = 1'b0,
    parameter int          MIN_CHECKS  = 10000
) (
    input  logic clk,
    output logic done,
    output int   errors
);

  localparam int EXTREMES = 5;
  localparam int CROSS_SETS = EXTREMES ** (2 * TERMS);
  localparam int SEGMENT_CYCLES = 2000;
  localparam int MIN_BYPASS_CHECKS = 1000;
  localparam int MIN_EARLY_CHECKS = 1000;
  localparam int MIN_HELD_CHECKS = 1000;
  localparam int MAX_REPORTS = 8;
  localparam logic [TERMS-1:0] NEGATE = NEGATE_BITS[TERMS-1:0];

  typedef logic [TERMS-1:0][A_W-1:0] operand_a_t;
  typedef logic [TERMS-1:0][B_W-1:0] operand_b_t;
  typedef logic [OUT_W-1:0] result_t;

  typedef enum int {
    RANDOM,
    EXTREME,
    BYPASS,
    HOLD
  } mode_e;

  localparam int SEGMENTS = 8;
  localparam mode_e SEGMENT_MODES[SEGMENTS] = '{
      RANDOM,
      EXTREME,
      HOLD,
      BYPASS,
      RANDOM,
      HOLD,
      EXTREME,
      BYPASS
  };

  operand_a_t in_a;
  operand_b_t in_b;
  logic       in_bypass;
  result_t    in_bypass_value;
  result_t    out_product;

  aq_mul #(
      .A_W   (A_W),
      .B_W   (B_W),
      .TERMS (TERMS),
      .NEGATE(NEGATE),
      .DROP_W(DROP_W),
      .OUT_W (OUT_W)
  ) u_dut (
      .clk            (clk),
      .in_a           (in_a),
      .in_b           (in_b),
      .in_bypass      (in_bypass),
      .in_bypass_value(in_bypass_value),
      .out_product    (out_product)
  );

  // ---------------------------------------------------------------------------
  // Reference model
  // ---------------------------------------------------------------------------
  function automatic longint sign_extend(input logic [63:0] value, input int width);
    return longint'(value << (64 - width)) >>> (64 - width);
  endfunction

  function automatic result_t model(input operand_a_t a, input operand_b_t b);
    longint sum;
    longint term;
    sum = 0;
    for (int t = 0; t < TERMS; t++) begin
      term = sign_extend(64'(a[t]), A_W) * sign_extend(64'(b[t]), B_W);
      sum  = NEGATE[t] ? sum - term : sum + term;
    end

    if (DROP_W > 0) begin
      sum = sum + (longint'(1) << (DROP_W > 0 ? DROP_W - 1 : 0));
      sum = sum >>> DROP_W;
    end
    return result_t'(sum);
  endfunction

  // ---------------------------------------------------------------------------
  // Operand sources
  // ---------------------------------------------------------------------------
  function automatic logic [63:0] random_bits(input int width);
    logic [63:0] value;
    value = {$urandom, $urandom};
    return width >= 64 ? value : value & ((64'd1 << width) - 1);
  endfunction

  // Most negative, most positive, zero, -1, +1
  function automatic logic [63:0] extreme_bits(input int width, input int index);
    logic [63:0] mask;
    mask = (64'd1 << width) - 1;
    case (index)
      0: return 64'd1 << (width - 1);
      1: return (64'd1 << (width - 1)) - 1;
      2: return 64'd0;
      3: return mask;
      default: return 64'd1;
    endcase
  endfunction

  function automatic logic [63:0] mixed_bits(input int width, input int extreme_percent);
    if (($urandom % 100) < 32'(extreme_percent)) begin
      return extreme_bits(width, int'($urandom % EXTREMES));
    end
    return random_bits(width);
  endfunction

  task automatic pick_operands(input int extreme_percent, output operand_a_t a,
                               output operand_b_t b);
    for (int t = 0; t < TERMS; t++) begin
      a[t] = A_W'(mixed_bits(A_W, extreme_percent));
      b[t] = B_W'(mixed_bits(B_W, extreme_percent));
    end

    // The power shape squares each element, so half its sets tie b to a
    if (SQUARE && $urandom % 2 == 0) begin
      for (int t = 0; t < TERMS; t++) begin
        b[t] = B_W'(a[t]);
      end
    end
  endtask

  function automatic result_t pick_bypass_value();
    if ($urandom % 4 == 0) begin
      return result_t'(extreme_bits(OUT_W, int'($urandom % EXTREMES)));
    end
    return result_t'(random_bits(OUT_W));
  endfunction

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------
  // Index 0 holds the set driven one falling edge ago, index 1 the one before
  result_t    expected           [2];
  logic       expected_valid     [2] = '{1'b0, 1'b0};
  operand_a_t history_a          [2];
  operand_b_t history_b          [2];
  logic       history_bypass     [2];
  logic       history_held       [2];
  int         product_checks = 0;
  int         bypass_checks = 0;
  int         held_checks = 0;
  int         early_checks = 0;
  int         cross_sets = 0;
  int         reports = 0;

  task automatic fail(input string message);
    if (reports < MAX_REPORTS) begin
      $display("ERROR: aq_mul %s at %0t: %s", NAME, $time, message);
    end
    reports++;
    errors++;
  endtask

  function automatic string describe(input int index);
    if (history_bypass[index]) begin
      return "bypass";
    end
    return $sformatf("a %h, b %h", history_a[index], history_b[index]);
  endfunction

  task automatic check_output();
    if (expected_valid[1]) begin
      if (out_product !== expected[1]) begin
        fail(
            $sformatf(
            "out_product %h, expected %h two clocks after %s", out_product, expected[1], describe(1)
            ));
      end
      if (history_bypass[1]) begin
        bypass_checks++;
      end else begin
        product_checks++;
      end
      if (history_held[1]) begin
        held_checks++;
      end
    end

    if (expected_valid[0] && expected_valid[1] && expected[0] != expected[1]) begin
      if (out_product === expected[0]) begin
        fail($sformatf(
             "out_product %h one clock after %s, expected only a clock later",
             out_product,
             describe(
                 0
             )
             ));
      end
      early_checks++;
    end
  endtask

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------
  task automatic apply(input operand_a_t a, input operand_b_t b, input logic bypass,
                       input result_t bypass_value, input logic held);
    @(negedge clk);
    check_output();

    in_a              = a;
    in_b              = b;
    in_bypass         = bypass;
    in_bypass_value   = bypass_value;

    expected[1]       = expected[0];
    expected_valid[1] = expected_valid[0];
    history_a[1]      = history_a[0];
    history_b[1]      = history_b[0];
    history_bypass[1] = history_bypass[0];
    history_held[1]   = history_held[0];

    expected[0]       = bypass ? bypass_value : model(a, b);
    expected_valid[0] = 1'b1;
    history_a[0]      = a;
    history_b[0]      = b;
    history_bypass[0] = bypass;
    history_held[0]   = held;
  endtask

  // Every combination of extreme values over all elements, one per clock
  task automatic run_cross();
    operand_a_t a;
    operand_b_t b;
    int         digits;
    for (int set = 0; set < CROSS_SETS; set++) begin
      digits = set;
      for (int t = 0; t < TERMS; t++) begin
        a[t]   = A_W'(extreme_bits(A_W, digits % EXTREMES));
        digits = digits / EXTREMES;
        b[t]   = B_W'(extreme_bits(B_W, digits % EXTREMES));
        digits = digits / EXTREMES;
      end
      apply(a, b, 1'b0, pick_bypass_value(), 1'b0);
      cross_sets++;
    end
  endtask

  task automatic run_segment(input mode_e mode);
    operand_a_t a;
    operand_b_t b;
    logic       bypass;
    result_t    bypass_value;
    int         cycles;
    int         hold_cycles;
    cycles = 0;
    while (cycles < SEGMENT_CYCLES) begin
      case (mode)
        RANDOM: begin
          pick_operands(0, a, b);
          bypass = $urandom % 10 == 0;
        end
        EXTREME: begin
          pick_operands(75, a, b);
          bypass = $urandom % 10 == 0;
        end
        BYPASS: begin
          pick_operands(50, a, b);
          bypass = $urandom % 2 == 0;
        end
        default: begin
          pick_operands(50, a, b);
          bypass = $urandom % 4 == 0;
        end
      endcase
      bypass_value = pick_bypass_value();

      // Hold the whole input set for two to six clocks
      hold_cycles  = mode == HOLD ? 2 + int'($urandom % 5) : 1;
      for (int repeat_index = 0; repeat_index < hold_cycles; repeat_index++) begin
        apply(a, b, bypass, bypass_value, repeat_index > 0);
        cycles++;
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Sequence and summary
  // ---------------------------------------------------------------------------
  initial begin
    int    checks;
    string prefix;
    done   = 1'b0;
    errors = 0;

    // The top seeds the random source at time zero
    @(negedge clk);
    run_cross();
    for (int segment = 0; segment < SEGMENTS; segment++) begin
      run_segment(SEGMENT_MODES[segment]);
    end

    // Flush the last two sets
    repeat (2) begin
      apply(history_a[0], history_b[0], history_bypass[0], in_bypass_value, 1'b1);
    end

    checks = product_checks + bypass_checks;
    if (checks < MIN_CHECKS) begin
      fail($sformatf("%0d checks, fewer than %0d", checks, MIN_CHECKS));
    end
    if (bypass_checks < MIN_BYPASS_CHECKS) begin
      fail($sformatf("%0d bypass checks, fewer than %0d", bypass_checks, MIN_BYPASS_CHECKS));
    end
    if (early_checks < MIN_EARLY_CHECKS) begin
      fail($sformatf("%0d one-clock checks, fewer than %0d", early_checks, MIN_EARLY_CHECKS));
    end
    if (held_checks < MIN_HELD_CHECKS) begin
      fail($sformatf("%0d held checks, fewer than %0d", held_checks, MIN_HELD_CHECKS));
    end
    if (cross_sets != CROSS_SETS) begin
      fail($sformatf("%0d extreme sets, expected %0d", cross_sets, CROSS_SETS));
    end

    prefix = $test$plusargs("no_figures") ? "INFO:" : "FIGURE:";
    $display(
        "%s aq_mul %s A_W=%0d B_W=%0d TERMS=%0d NEGATE=%b DROP_W=%0d OUT_W=%0d: %0d checks (%0d product, %0d bypass, %0d held, %0d extreme sets), %0d one-clock checks, %0d errors",
        prefix, NAME, A_W, B_W, TERMS, NEGATE, DROP_W, OUT_W, checks, product_checks,
        bypass_checks, held_checks, cross_sets, early_checks, errors);
    done = 1'b1;
  end

endmodule
