// =============================================================================
// aq_xform_ctl_if.sv  Transform start, exponent and completion
// =============================================================================

interface aq_xform_ctl_if;
  import aq_pkg::*;

  // start side
  logic                      ready;
  logic                      start;
  logic signed [SHIFT_W-1:0] in_shift;
  logic signed [  EXP_W-1:0] in_exp;

  // output side
  logic signed [  EXP_W-1:0] out_exp;
  logic                      done;
  logic                      done_sat;

  modport engine(
      output ready,
      input start,
      input in_shift,
      input in_exp,
      output out_exp,
      output done,
      output done_sat
  );

  modport control(
      input ready,
      output start,
      output in_shift,
      output in_exp,
      input out_exp,
      input done,
      input done_sat
  );

  modport monitor(
      input ready,
      input start,
      input in_shift,
      input in_exp,
      input out_exp,
      input done,
      input done_sat
  );

endinterface
