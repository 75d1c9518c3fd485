// =============================================================================
// aq_capture_ctl_if.sv  Capture control and status for the register file
// =============================================================================

interface aq_capture_ctl_if;
  import aq_pkg::*;

  // control
  capture_mode_e                    mode;
  logic          [CAP_BLOCKS_W-1:0] one_shot_blocks;
  logic                             start;
  logic                             stop;

  // status
  logic                             running;
  logic                             start_ready;
  logic                             epoch_valid;
  logic          [     EPOCH_W-1:0] newest_epoch;
  logic          [     EPOCH_W-1:0] oldest_epoch;
  logic                             done_event;
  logic                             overflow_event;
  logic                             gap_event;
  logic                             overrun_event;

  modport host(
      output mode,
      output one_shot_blocks,
      output start,
      output stop,
      input running,
      input start_ready,
      input epoch_valid,
      input newest_epoch,
      input oldest_epoch,
      input done_event,
      input overflow_event,
      input gap_event,
      input overrun_event
  );

  modport capture(
      input mode,
      input one_shot_blocks,
      input start,
      input stop,
      output running,
      output start_ready,
      output epoch_valid,
      output newest_epoch,
      output oldest_epoch,
      output done_event,
      output overflow_event,
      output gap_event,
      output overrun_event
  );

endinterface
