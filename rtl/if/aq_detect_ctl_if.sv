// =============================================================================
// aq_detect_ctl_if.sv  Detect job control, transform context and results
// =============================================================================

interface aq_detect_ctl_if;
  import aq_pkg::*;

  // job control
  logic                         job_start;
  logic        [   RATIO_W-1:0] ratio;
  logic                         job_finish;

  // correlation transform context, pulsed with the transform start
  logic                         context_valid;
  logic        [    CELL_W-1:0] doppler_cell;
  logic        [ACC_SLOT_W-1:0] acc_slot;
  logic                         first_block;
  logic                         last_block;

  // results, held from result_valid until the next job_start
  logic                         ready;
  logic                         result_valid;
  logic        [   POWER_W-1:0] peak_mant;
  logic        [     POS_W-1:0] peak_index;
  logic        [    CELL_W-1:0] peak_cell;
  logic        [   POWER_W-1:0] second_mant;
  logic        [     POS_W-1:0] second_index;
  logic        [   POWER_W-1:0] floor_mant;
  logic signed [     EXP_W-1:0] power_exp;
  logic                         detected;
  logic                         saturated;
  logic                         zero_power;

  modport control(
      output job_start,
      output ratio,
      output job_finish,
      output context_valid,
      output doppler_cell,
      output acc_slot,
      output first_block,
      output last_block,
      input ready,
      input result_valid,
      input peak_mant,
      input peak_index,
      input peak_cell,
      input second_mant,
      input second_index,
      input floor_mant,
      input power_exp,
      input detected,
      input saturated,
      input zero_power
  );

  modport detect(
      input job_start,
      input ratio,
      input job_finish,
      input context_valid,
      input doppler_cell,
      input acc_slot,
      input first_block,
      input last_block,
      output ready,
      output result_valid,
      output peak_mant,
      output peak_index,
      output peak_cell,
      output second_mant,
      output second_index,
      output floor_mant,
      output power_exp,
      output detected,
      output saturated,
      output zero_power
  );

endinterface
