// =============================================================================
// aq_store_narrow.sv  Working value to stored value, rounded half to even
// =============================================================================

module aq_store_narrow
  import aq_pkg::*;
(
    input  logic signed [DATA_W-1:0] value,
    output logic signed [SPEC_W-1:0] narrow,
    output logic                     clipped
);

  localparam int DROP = DATA_W - SPEC_W;

  // ---------------------------------------------------------------------------
  // Round
  // ---------------------------------------------------------------------------
  logic signed [SPEC_W-1:0] truncated;
  logic                     half;
  logic                     sticky;
  logic                     up;
  logic signed [  SPEC_W:0] rounded;

  assign truncated = value[DATA_W-1:DROP];
  assign half      = value[DROP-1];
  assign sticky    = |value[DROP-2:0];
  assign up        = half && (sticky || truncated[0]);
  assign rounded   = (SPEC_W + 1)'(truncated) + (SPEC_W + 1)'(up);

  // ---------------------------------------------------------------------------
  // Clip
  // ---------------------------------------------------------------------------
  // Only the largest positive values can round past the top
  assign clipped   = rounded[SPEC_W] != rounded[SPEC_W-1];
  assign narrow    = clipped ? {1'b0, {(SPEC_W - 1) {1'b1}}} : rounded[SPEC_W-1:0];

endmodule
