// =============================================================================
// aq_epoch_if.sv  Snapshot residency and epoch pinning
// =============================================================================

interface aq_epoch_if;
  import aq_pkg::*;

  // residency, from capture
  logic               epoch_valid;
  logic [EPOCH_W-1:0] newest_epoch;
  logic [EPOCH_W-1:0] oldest_epoch;
  logic [EPOCH_W-1:0] current_epoch;
  logic               running;
  logic               gap;

  // pin, from sequencer
  logic               pin_valid;
  logic [EPOCH_W-1:0] pin_epoch;

  modport capture(
      output epoch_valid,
      output newest_epoch,
      output oldest_epoch,
      output current_epoch,
      output running,
      output gap,
      input pin_valid,
      input pin_epoch
  );

  modport sequencer(
      input epoch_valid,
      input newest_epoch,
      input oldest_epoch,
      input current_epoch,
      input running,
      input gap,
      output pin_valid,
      output pin_epoch
  );

endinterface
