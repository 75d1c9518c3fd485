// =============================================================================
// aq_detect_topk.sv  Systolic list of the largest values of one lane
// =============================================================================

module aq_detect_topk #(
    parameter int DEPTH   = 10,
    parameter int VALUE_W = 30,
    parameter int INDEX_W = 10
) (
    input logic clk,
    input logic rst_n,
    input logic clear,

    input logic               in_valid,
    input logic [VALUE_W-1:0] in_value,
    input logic [INDEX_W-1:0] in_index,

    output logic [DEPTH-1:0]              entry_valid,
    output logic [DEPTH-1:0][VALUE_W-1:0] entry_value,
    output logic [DEPTH-1:0][INDEX_W-1:0] entry_index,
    output logic                          busy
);

  // ---------------------------------------------------------------------------
  // Cells
  // ---------------------------------------------------------------------------
  // An item enters position 0 and moves one position per clock. Each position
  // keeps the better of its entry and the passing item and hands the other on,
  // so position i ends up with the (i+1)-th largest value, ties going to the
  // lower index. What the last position hands on drops out of the list.
  localparam int PASSES = DEPTH - 1;

  logic [PASSES-1:0]              pass_valid;
  logic [PASSES-1:0][VALUE_W-1:0] pass_value;
  logic [PASSES-1:0][INDEX_W-1:0] pass_index;

  logic [ DEPTH-1:0]              arrive_valid;
  logic [ DEPTH-1:0][VALUE_W-1:0] arrive_value;
  logic [ DEPTH-1:0][INDEX_W-1:0] arrive_index;
  logic [ DEPTH-1:0]              take;

  assign arrive_valid = {pass_valid, in_valid};
  assign arrive_value = {pass_value, in_value};
  assign arrive_index = {pass_index, in_index};

  // One compare per position and clock
  always_comb begin
    for (int position = 0; position < DEPTH; position++) begin
      logic value_greater;
      logic value_equal;
      logic index_lower;
      value_greater = arrive_value[position] > entry_value[position];
      value_equal = arrive_value[position] == entry_value[position];
      index_lower = arrive_index[position] < entry_index[position];
      take[position] = arrive_valid[position] &&
          (!entry_valid[position] || value_greater || (value_equal && index_lower));
    end
  end

  // Entries
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      entry_valid <= '0;
    end else begin
      entry_valid <= entry_valid | take;
    end
  end

  always_ff @(posedge clk) begin
    for (int position = 0; position < DEPTH; position++) begin
      if (take[position]) begin
        entry_value[position] <= arrive_value[position];
        entry_index[position] <= arrive_index[position];
      end
    end
  end

  // Items handed on
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      pass_valid <= '0;
    end else begin
      for (int position = 0; position < PASSES; position++) begin
        pass_valid[position] <= take[position] ? entry_valid[position] : arrive_valid[position];
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int position = 0; position < PASSES; position++) begin
      pass_value[position] <= take[position] ? entry_value[position] : arrive_value[position];
      pass_index[position] <= take[position] ? entry_index[position] : arrive_index[position];
    end
  end

  assign busy = |pass_valid;

endmodule
