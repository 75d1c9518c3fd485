// =============================================================================
// aq_detect_merge_chk.sv  Peak tie cover points
// =============================================================================

module aq_detect_merge_chk
  import aq_pkg::*;
#(
    parameter int DEPTH   = 10,
    parameter int VALUE_W = 30
) (
    input logic clk,
    input logic rst_n,

    // lane lists at the start of a cell
    input logic                                     start,
    input logic [LANES-1:0][DEPTH-1:0]              list_valid,
    input logic [LANES-1:0][DEPTH-1:0][VALUE_W-1:0] list_value,

    // comparison with the job best
    input logic compare,
    input logic best_valid,
    input logic value_nonzero,
    input logic best_nonzero,
    input logic exp_equal,
    input logic mant_equal,
    input logic cell_equal
);

  // ---------------------------------------------------------------------------
  // Cell peak tie
  // ---------------------------------------------------------------------------
  // Lists are sorted, so a tie for the cell peak shows as two lane heads of
  // the largest value, or a lane head equal to the entry behind it.
  logic [VALUE_W-1:0] head_max;
  logic               head_any;
  logic [        3:0] head_ties;
  logic               lane_tie;
  logic               index_tie;

  always_comb begin
    head_max  = '0;
    head_any  = 1'b0;
    head_ties = '0;
    lane_tie  = 1'b0;
    for (int lane = 0; lane < LANES; lane++) begin
      if (list_valid[lane][0] && (!head_any || list_value[lane][0] > head_max)) begin
        head_max = list_value[lane][0];
        head_any = 1'b1;
      end
    end
    for (int lane = 0; lane < LANES; lane++) begin
      if (list_valid[lane][0] && list_value[lane][0] == head_max) begin
        head_ties = head_ties + 4'd1;
        if (list_valid[lane][1] && list_value[lane][1] == head_max) lane_tie = 1'b1;
      end
    end
    index_tie = head_any && head_max != '0 && (head_ties > 4'd1 || lane_tie);
  end

  // ---------------------------------------------------------------------------
  // Cover points
  // ---------------------------------------------------------------------------
  cp_detect_peak_tie_broken_by_index :
  cover property (@(posedge clk) disable iff (!rst_n) start && index_tie);

  cp_detect_peak_tie_broken_by_cell :
  cover property (@(posedge clk) disable iff (!rst_n)
    compare && best_valid && value_nonzero && best_nonzero && exp_equal && mant_equal &&
        !cell_equal);

endmodule

bind aq_detect_merge aq_detect_merge_chk #(
    .DEPTH  (DEPTH),
    .VALUE_W(VALUE_W)
) u_detect_merge_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .start        (state == IDLE && start),
    .list_valid   (list_valid),
    .list_value   (list_value),
    .compare      (state == COMPARE && step == STEP_W'(1)),
    .best_valid   (best_valid),
    .value_nonzero(norm_nonzero),
    .best_nonzero (best_nonzero),
    .exp_equal    (exp_equal),
    .mant_equal   (mant_equal),
    .cell_equal   (cell_equal)
);
