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
  //
  // A position registers its old entry, the last arrival and the outcome of
  // their compare, and resolves the two one clock later. The next arrival is
  // compared with both candidates at once and the registered outcome picks the
  // result, so the compare-to-update loop holds one compare and two muxes, and
  // the wide muxes are driven by register copies of the outcome.
  localparam int KEY_W = VALUE_W + INDEX_W;
  localparam int ITEM_W = KEY_W + 1;
  localparam int COPIES = 3;
  localparam int SPAN = (ITEM_W + COPIES - 1) / COPIES;

  // Larger value first, then lower index
  typedef struct packed {
    logic               valid;
    logic [VALUE_W-1:0] value;
    logic [INDEX_W-1:0] index_inverse;
  } item_t;

  function automatic logic better(input item_t a, input item_t b);
    return a.valid && (!b.valid || {a.value, a.index_inverse} > {b.value, b.index_inverse});
  endfunction

  function automatic item_t select(input item_t when_set, input item_t when_clear,
                                   input logic [COPIES-1:0] choose);
    logic [ITEM_W-1:0] set_bits;
    logic [ITEM_W-1:0] clear_bits;
    logic [ITEM_W-1:0] result;
    set_bits   = when_set;
    clear_bits = when_clear;
    for (int bit_index = 0; bit_index < ITEM_W; bit_index++) begin
      result[bit_index] = choose[bit_index/SPAN] ? set_bits[bit_index] : clear_bits[bit_index];
    end
    return result;
  endfunction

  item_t [DEPTH-1:0]             held;
  item_t [DEPTH-1:0]             last;
  logic  [DEPTH-1:0]             took;
  logic  [DEPTH-1:0][COPIES-1:0] took_entry;
  logic  [DEPTH-1:0][COPIES-1:0] took_pass;
  item_t [DEPTH-1:0]             entry;
  // The item passed on by the last position falls off the list and is unused
  /* verilator lint_off UNUSEDSIGNAL */
  item_t [DEPTH-1:0]             passed;
  /* verilator lint_on UNUSEDSIGNAL */
  item_t [DEPTH-1:0]             arrive;
  logic  [DEPTH-1:0]             take;

  always_comb begin
    for (int position = 0; position < DEPTH; position++) begin
      entry[position]  = select(last[position], held[position], took_entry[position]);
      passed[position] = select(held[position], last[position], took_pass[position]);
    end
  end

  assign arrive[0] = '{valid: in_valid, value: in_value, index_inverse: ~in_index};

  for (genvar position = 1; position < DEPTH; position++) begin : gen_arrive
    assign arrive[position] = passed[position-1];
  end

  // One compare per candidate, position and clock
  always_comb begin
    for (int position = 0; position < DEPTH; position++) begin
      take[position] = took[position] ? better(arrive[position], last[position]) :
          better(arrive[position], held[position]);
    end
  end

  // ---------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------
  // Only the valid bits and the outcome are cleared
  always_ff @(posedge clk) begin
    held <= entry;
    last <= arrive;
    took <= take;
    if (!rst_n || clear) begin
      for (int position = 0; position < DEPTH; position++) begin
        held[position].valid <= 1'b0;
        last[position].valid <= 1'b0;
      end
      took <= '0;
    end
  end

  // Copies of the outcome, kept apart in synthesis, each driving a slice of a mux
  (* keep *)
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      took_entry <= '0;
      took_pass  <= '0;
    end else begin
      for (int position = 0; position < DEPTH; position++) begin
        took_entry[position] <= {COPIES{take[position]}};
        took_pass[position]  <= {COPIES{take[position]}};
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  always_comb begin
    for (int position = 0; position < DEPTH; position++) begin
      entry_valid[position] = entry[position].valid;
      entry_value[position] = entry[position].value;
      entry_index[position] = ~entry[position].index_inverse;
    end
  end

  // An item on its way to the next position always follows an arrival of the
  // last clock. Busy looks at the registered arrivals only, to keep the list
  // muxes out of the path to ctl.ready.
  always_comb begin
    busy = 1'b0;
    for (int position = 0; position < DEPTH - 1; position++) begin
      busy |= last[position].valid;
    end
  end

endmodule
