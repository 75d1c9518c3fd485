// =============================================================================
// aq_job_if.sv  Fetched jobs from host to sequencer
// =============================================================================

interface aq_job_if;
  import aq_pkg::*;

  logic                       valid;
  logic                       ready;
  status_e                    status;
  logic    [       SEQ_W-1:0] seq;
  logic    [RING_INDEX_W-1:0] desc_index;
  logic    [   JOB_TAG_W-1:0] tag;
  logic    [     EPOCH_W-1:0] start_epoch;
  logic    [    BLOCKS_W-1:0] blocks;
  logic    [     PHASE_W-1:0] centre_freq;
  logic    [     RATIO_W-1:0] ratio;
  logic                       chip_buffer;

  // chip buffer free again once the code transform has read it
  logic                       chip_release;

  modport host(
      output valid,
      input ready,
      output status,
      output seq,
      output desc_index,
      output tag,
      output start_epoch,
      output blocks,
      output centre_freq,
      output ratio,
      output chip_buffer,
      input chip_release
  );

  modport sequencer(
      input valid,
      output ready,
      input status,
      input seq,
      input desc_index,
      input tag,
      input start_epoch,
      input blocks,
      input centre_freq,
      input ratio,
      input chip_buffer,
      output chip_release
  );

endinterface
