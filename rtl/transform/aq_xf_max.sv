// =============================================================================
// aq_xf_max.sv  Largest magnitude written by a pass
// =============================================================================

module aq_xf_max
  import aq_pkg::DATA_W;
  import aq_xf_pass_pkg::*;
(
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          valid,
    input  logic                          final_step,
    input  logic [ SLOTS-1:0]             enable,
    input  logic [ SLOTS-1:0][DATA_W-1:0] data_re,
    input  logic [ SLOTS-1:0][DATA_W-1:0] data_im,
    output logic                          bits_valid,
    output logic [BITS_W-1:0]             bits
);

  // ---------------------------------------------------------------------------
  // Stage 1: OR of magnitudes
  // ---------------------------------------------------------------------------
  // The ones' complement of a negative value is |x| - 1, so the OR has the bit
  // length of the largest magnitude or one less. The shift choice allows for it.
  logic [DATA_W-1:0] step_or;

  function automatic logic [DATA_W-1:0] magnitude(input logic [DATA_W-1:0] value);
    return value ^ {DATA_W{value[DATA_W-1]}};
  endfunction

  always_comb begin
    step_or = '0;
    for (int i = 0; i < SLOTS; i++) begin
      if (enable[i]) step_or = step_or | magnitude(data_re[i]) | magnitude(data_im[i]);
    end
  end

  logic              valid_1;
  logic              final_1;
  logic [DATA_W-1:0] or_1;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_1 <= 1'b0;
      final_1 <= 1'b0;
    end else begin
      valid_1 <= valid;
      final_1 <= valid && final_step;
    end
  end

  always_ff @(posedge clk) begin
    if (valid) or_1 <= step_or;
  end

  // ---------------------------------------------------------------------------
  // Stage 2: accumulate over the pass
  // ---------------------------------------------------------------------------
  logic [DATA_W-1:0] total;
  logic [DATA_W-1:0] pass_or;
  logic              pass_valid;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      total      <= '0;
      pass_valid <= 1'b0;
    end else begin
      pass_valid <= final_1;
      if (final_1) total <= '0;
      else if (valid_1) total <= total | or_1;
    end
  end

  always_ff @(posedge clk) begin
    if (final_1) pass_or <= total | or_1;
  end

  // ---------------------------------------------------------------------------
  // Stage 3: bit length
  // ---------------------------------------------------------------------------
  logic [BITS_W-1:0] length;

  always_comb begin
    length = '0;
    for (int i = 0; i < DATA_W; i++) begin
      if (pass_or[i]) length = BITS_W'(i + 1);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) bits_valid <= 1'b0;
    else bits_valid <= pass_valid;
  end

  always_ff @(posedge clk) begin
    if (pass_valid) bits <= length;
  end

endmodule
