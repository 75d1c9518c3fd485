// =============================================================================
// aq_store_cmd_if.sv  Spectrum store write arming and correlation reads
// =============================================================================

interface aq_store_cmd_if;
  import aq_pkg::*;

  // write arming, before a code or data transform
  logic                          arm;
  logic                          arm_code;
  logic        [     SLOT_W-1:0] arm_slot;

  // correlation read
  logic                          read_start;
  logic        [     SLOT_W-1:0] read_slot;
  logic signed [BIN_SHIFT_W-1:0] read_shift;

  logic                          ready;
  logic signed [    SHIFT_W-1:0] src_shift;
  logic signed [      EXP_W-1:0] src_exp;
  logic                          read_sat;

  modport control(
      output arm,
      output arm_code,
      output arm_slot,
      output read_start,
      output read_slot,
      output read_shift,
      input ready,
      input src_shift,
      input src_exp,
      input read_sat
  );

  modport store(
      input arm,
      input arm_code,
      input arm_slot,
      input read_start,
      input read_slot,
      input read_shift,
      output ready,
      output src_shift,
      output src_exp,
      output read_sat
  );

endinterface
