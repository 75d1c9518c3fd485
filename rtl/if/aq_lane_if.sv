// =============================================================================
// aq_lane_if.sv  Five-point lane beat between transform and its neighbours
// =============================================================================

interface aq_lane_if #(
    parameter int INDEX_W = 10
);
  import aq_pkg::*;

  logic                           valid;
  logic [INDEX_W-1:0]             index;
  logic [  LANES-1:0][DATA_W-1:0] re;
  logic [  LANES-1:0][DATA_W-1:0] im;

  modport source(output valid, output index, output re, output im);

  modport sink(input valid, input index, input re, input im);

endinterface
