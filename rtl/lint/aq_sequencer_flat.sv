// =============================================================================
// aq_sequencer_flat.sv  Flat-port shell of aq_sequencer for unit synthesis
// =============================================================================

// Yosys refuses interface ports on the top module, so a unit synthesized
// alone needs flat ports. This shell is not part of any build.

module aq_sequencer_flat
  import aq_pkg::*;
#(
    parameter bit WIDEBAND = 1'b0
) (
    input logic clk,
    input logic rst_n,

    // jobs
    input  logic                       job_valid,
    output logic                       job_ready,
    input  status_e                    job_status,
    input  logic    [       SEQ_W-1:0] job_seq,
    input  logic    [RING_INDEX_W-1:0] job_desc_index,
    input  logic    [   JOB_TAG_W-1:0] job_tag,
    input  logic    [     EPOCH_W-1:0] job_start_epoch,
    input  logic    [    BLOCKS_W-1:0] job_blocks,
    input  logic    [     PHASE_W-1:0] job_centre_freq,
    input  logic    [     RATIO_W-1:0] job_ratio,
    input  logic                       job_chip_buffer,
    output logic                       job_chip_release,

    // records
    output logic                                    rec_valid,
    input  logic                                    rec_ready,
    output logic [RECORD_WORDS-1:0][AXI_DATA_W-1:0] rec_data,
    input  logic                                    rec_abort_request,
    output logic                                    rec_abort_dropped,
    output logic                                    rec_abort_taken,
    output logic [       SEQ_W-1:0]                 rec_abort_seq,
    output logic                                    rec_busy,
    output logic [       SEQ_W-1:0]                 rec_current_seq,

    // epochs
    input  logic               epoch_epoch_valid,
    input  logic [EPOCH_W-1:0] epoch_newest_epoch,
    input  logic [EPOCH_W-1:0] epoch_oldest_epoch,
    input  logic [EPOCH_W-1:0] epoch_current_epoch,
    input  logic               epoch_running,
    input  logic               epoch_gap,
    output logic               epoch_pin_valid,
    output logic [EPOCH_W-1:0] epoch_pin_epoch,

    // transform control
    input  logic                      xf_ready,
    output logic                      xf_start,
    output logic signed [SHIFT_W-1:0] xf_in_shift,
    output logic signed [  EXP_W-1:0] xf_in_exp,
    input  logic                      xf_done,
    input  logic                      xf_done_sat,

    // replica commands
    output logic                      replica_start,
    output xform_kind_e               replica_kind,
    output logic        [EPOCH_W-1:0] replica_epoch,
    output logic                      replica_offset,
    output logic        [PHASE_W-1:0] replica_centre_freq,
    output logic                      replica_chip_buffer,
    input  logic                      replica_ready,
    input  logic signed [SHIFT_W-1:0] replica_src_shift,
    input  logic signed [  EXP_W-1:0] replica_src_exp,

    // spectrum store commands
    output logic                          store_arm,
    output logic                          store_arm_code,
    output logic        [     SLOT_W-1:0] store_arm_slot,
    output logic                          store_read_start,
    output logic        [     SLOT_W-1:0] store_read_slot,
    output logic signed [BIN_SHIFT_W-1:0] store_read_shift,
    input  logic                          store_ready,
    input  logic signed [    SHIFT_W-1:0] store_src_shift,
    input  logic signed [      EXP_W-1:0] store_src_exp,
    input  logic                          store_read_sat,

    // detect control
    output logic                         detect_job_start,
    output logic        [   RATIO_W-1:0] detect_ratio,
    output logic                         detect_job_finish,
    output logic                         detect_context_valid,
    output logic        [    CELL_W-1:0] detect_doppler_cell,
    output logic        [ACC_SLOT_W-1:0] detect_acc_slot,
    output logic                         detect_first_block,
    output logic                         detect_last_block,
    input  logic                         detect_ready,
    input  logic                         detect_result_valid,
    input  logic        [   POWER_W-1:0] detect_peak_mant,
    input  logic        [     POS_W-1:0] detect_peak_index,
    input  logic        [    CELL_W-1:0] detect_peak_cell,
    input  logic        [   POWER_W-1:0] detect_second_mant,
    input  logic        [     POS_W-1:0] detect_second_index,
    input  logic        [   POWER_W-1:0] detect_floor_mant,
    input  logic signed [     EXP_W-1:0] detect_power_exp,
    input  logic                         detect_detected,
    input  logic                         detect_saturated,
    input  logic                         detect_zero_power,

    // transform source
    output xform_kind_e source_kind
);

  aq_job_if job ();
  aq_record_if rec ();
  aq_epoch_if epoch ();
  aq_xform_ctl_if xf ();
  aq_replica_cmd_if replica ();
  aq_store_cmd_if store ();
  aq_detect_ctl_if detect ();

  // ---------------------------------------------------------------------------
  // Jobs
  // ---------------------------------------------------------------------------
  assign job.valid           = job_valid;
  assign job.status          = job_status;
  assign job.seq             = job_seq;
  assign job.desc_index      = job_desc_index;
  assign job.tag             = job_tag;
  assign job.start_epoch     = job_start_epoch;
  assign job.blocks          = job_blocks;
  assign job.centre_freq     = job_centre_freq;
  assign job.ratio           = job_ratio;
  assign job.chip_buffer     = job_chip_buffer;
  assign job_ready           = job.ready;
  assign job_chip_release    = job.chip_release;

  // ---------------------------------------------------------------------------
  // Records
  // ---------------------------------------------------------------------------
  assign rec.ready           = rec_ready;
  assign rec.abort_request   = rec_abort_request;
  assign rec_valid           = rec.valid;
  assign rec_data            = rec.data;
  assign rec_abort_dropped   = rec.abort_dropped;
  assign rec_abort_taken     = rec.abort_taken;
  assign rec_abort_seq       = rec.abort_seq;
  assign rec_busy            = rec.busy;
  assign rec_current_seq     = rec.current_seq;

  // ---------------------------------------------------------------------------
  // Epochs
  // ---------------------------------------------------------------------------
  assign epoch.epoch_valid   = epoch_epoch_valid;
  assign epoch.newest_epoch  = epoch_newest_epoch;
  assign epoch.oldest_epoch  = epoch_oldest_epoch;
  assign epoch.current_epoch = epoch_current_epoch;
  assign epoch.running       = epoch_running;
  assign epoch.gap           = epoch_gap;
  assign epoch_pin_valid     = epoch.pin_valid;
  assign epoch_pin_epoch     = epoch.pin_epoch;

  // ---------------------------------------------------------------------------
  // Transform
  // ---------------------------------------------------------------------------
  assign xf.ready            = xf_ready;
  assign xf.done             = xf_done;
  assign xf.done_sat         = xf_done_sat;
  assign xf_start            = xf.start;
  assign xf_in_shift         = xf.in_shift;
  assign xf_in_exp           = xf.in_exp;

  // The sequencer does not read the result exponent
  logic unused_xf;
  assign xf.out_exp           = '0;
  assign unused_xf            = ^xf.out_exp;

  // ---------------------------------------------------------------------------
  // Replica
  // ---------------------------------------------------------------------------
  assign replica.ready        = replica_ready;
  assign replica.src_shift    = replica_src_shift;
  assign replica.src_exp      = replica_src_exp;
  assign replica_start        = replica.start;
  assign replica_kind         = replica.kind;
  assign replica_epoch        = replica.epoch;
  assign replica_offset       = replica.offset;
  assign replica_centre_freq  = replica.centre_freq;
  assign replica_chip_buffer  = replica.chip_buffer;

  // ---------------------------------------------------------------------------
  // Spectrum store
  // ---------------------------------------------------------------------------
  assign store.ready          = store_ready;
  assign store.src_shift      = store_src_shift;
  assign store.src_exp        = store_src_exp;
  assign store.read_sat       = store_read_sat;
  assign store_arm            = store.arm;
  assign store_arm_code       = store.arm_code;
  assign store_arm_slot       = store.arm_slot;
  assign store_read_start     = store.read_start;
  assign store_read_slot      = store.read_slot;
  assign store_read_shift     = store.read_shift;

  // ---------------------------------------------------------------------------
  // Detect
  // ---------------------------------------------------------------------------
  assign detect.ready         = detect_ready;
  assign detect.result_valid  = detect_result_valid;
  assign detect.peak_mant     = detect_peak_mant;
  assign detect.peak_index    = detect_peak_index;
  assign detect.peak_cell     = detect_peak_cell;
  assign detect.second_mant   = detect_second_mant;
  assign detect.second_index  = detect_second_index;
  assign detect.floor_mant    = detect_floor_mant;
  assign detect.power_exp     = detect_power_exp;
  assign detect.detected      = detect_detected;
  assign detect.saturated     = detect_saturated;
  assign detect.zero_power    = detect_zero_power;
  assign detect_job_start     = detect.job_start;
  assign detect_ratio         = detect.ratio;
  assign detect_job_finish    = detect.job_finish;
  assign detect_context_valid = detect.context_valid;
  assign detect_doppler_cell  = detect.doppler_cell;
  assign detect_acc_slot      = detect.acc_slot;
  assign detect_first_block   = detect.first_block;
  assign detect_last_block    = detect.last_block;

  aq_sequencer #(
      .WIDEBAND(WIDEBAND)
  ) u_sequencer (
      .clk        (clk),
      .rst_n      (rst_n),
      .job        (job),
      .rec        (rec),
      .epoch      (epoch),
      .xf         (xf),
      .replica    (replica),
      .store      (store),
      .detect     (detect),
      .source_kind(source_kind)
  );

endmodule
