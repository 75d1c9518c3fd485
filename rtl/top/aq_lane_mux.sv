// =============================================================================
// aq_lane_mux.sv  Transform input selection between replica and store
// =============================================================================

module aq_lane_mux
  import aq_pkg::*;
(
    input xform_kind_e      source_kind,
          aq_lane_if.sink   replica_lane,
          aq_lane_if.sink   store_lane,
          aq_lane_if.source xform_lane
);

  always_comb begin
    if (source_kind == XF_CORR) begin
      xform_lane.valid = store_lane.valid;
      xform_lane.index = store_lane.index;
      xform_lane.re    = store_lane.re;
      xform_lane.im    = store_lane.im;
    end else begin
      xform_lane.valid = replica_lane.valid;
      xform_lane.index = replica_lane.index;
      xform_lane.re    = replica_lane.re;
      xform_lane.im    = replica_lane.im;
    end
  end

endmodule
