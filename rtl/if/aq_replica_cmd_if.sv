// =============================================================================
// aq_replica_cmd_if.sv  Replica start and source scaling
// =============================================================================

interface aq_replica_cmd_if;
  import aq_pkg::*;

  logic                      start;
  xform_kind_e               kind;
  logic        [EPOCH_W-1:0] epoch;
  logic                      offset;
  logic        [PHASE_W-1:0] centre_freq;
  logic                      chip_buffer;

  logic                      ready;
  logic signed [SHIFT_W-1:0] src_shift;
  logic signed [  EXP_W-1:0] src_exp;

  modport control(
      output start,
      output kind,
      output epoch,
      output offset,
      output centre_freq,
      output chip_buffer,
      input ready,
      input src_shift,
      input src_exp
  );

  modport replica(
      input start,
      input kind,
      input epoch,
      input offset,
      input centre_freq,
      input chip_buffer,
      output ready,
      output src_shift,
      output src_exp
  );

endinterface
