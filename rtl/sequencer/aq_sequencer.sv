// =============================================================================
// aq_sequencer.sv  Job sequencer of the acquisition engine
// =============================================================================

module aq_sequencer
  import aq_pkg::*;
#(
    parameter bit WIDEBAND = 1'b0
) (
    input logic clk,
    input logic rst_n,

           aq_job_if.sequencer       job,
           aq_record_if.sequencer    rec,
           aq_epoch_if.sequencer     epoch,
           aq_xform_ctl_if.control   xf,
           aq_replica_cmd_if.control replica,
           aq_store_cmd_if.control   store,
           aq_detect_ctl_if.control  detect,
    output xform_kind_e              source_kind
);

  localparam int SLOTS = slots_of(WIDEBAND);
  localparam int LENGTH_W = $clog2(SLOTS + 1);

  // ---------------------------------------------------------------------------
  // Internal connections
  // ---------------------------------------------------------------------------
  logic                            tag_flush;
  logic                            cover_start;
  logic [ EPOCH_W-1:0]             cover_epoch;
  logic [LENGTH_W-1:0]             cover_length;
  logic                            loop_setup_start;
  logic [ EPOCH_W-1:0]             loop_setup_epoch;
  logic [LENGTH_W-1:0]             loop_setup_length;
  logic                            loop_setup_offset;
  logic [ PHASE_W-1:0]             loop_setup_centre;
  logic                            loop_setup_keep_both;
  logic                            setup_start;
  logic [ EPOCH_W-1:0]             setup_epoch;
  logic [LENGTH_W-1:0]             setup_length;
  logic                            setup_offset;
  logic [ PHASE_W-1:0]             setup_centre;
  logic                            setup_keep_both;
  logic                            setup_busy;
  logic                            setup_done;
  logic [   SLOTS-1:0][SLOT_W-1:0] group_slot;
  logic [   SLOTS-1:0]             group_miss;
  logic [   SLOTS-1:0]             group_covered;
  logic                            write_valid;
  logic [  SLOT_W-1:0]             write_slot;
  logic [ EPOCH_W-1:0]             write_epoch;
  logic                            write_offset;
  logic [ PHASE_W-1:0]             write_centre;

  logic                            go;
  logic                            halt;
  logic [BLOCKS_W-1:0]             blocks;
  logic [ EPOCH_W-1:0]             start_epoch;
  logic [ PHASE_W-1:0]             centre_freq;
  logic                            chip_buffer;
  logic                            loop_finished;
  logic                            loop_saturated;
  logic                            loop_final_started;
  logic                            loop_final_firing;
  logic                            loop_chip_release;

  // ---------------------------------------------------------------------------
  // Job intake and records
  // ---------------------------------------------------------------------------
  aq_seq_job #(
      .WIDEBAND(WIDEBAND)
  ) u_job (
      .clk                (clk),
      .rst_n              (rst_n),
      .job_valid          (job.valid),
      .job_ready          (job.ready),
      .job_status         (job.status),
      .job_seq            (job.seq),
      .job_desc_index     (job.desc_index),
      .job_tag            (job.tag),
      .job_start_epoch    (job.start_epoch),
      .job_blocks         (job.blocks),
      .job_centre_freq    (job.centre_freq),
      .job_ratio          (job.ratio),
      .job_chip_buffer    (job.chip_buffer),
      .job_chip_release   (job.chip_release),
      .rec_valid          (rec.valid),
      .rec_ready          (rec.ready),
      .rec_data           (rec.data),
      .abort_request      (rec.abort_request),
      .abort_dropped      (rec.abort_dropped),
      .abort_taken        (rec.abort_taken),
      .abort_seq          (rec.abort_seq),
      .busy               (rec.busy),
      .current_seq        (rec.current_seq),
      .epoch_valid        (epoch.epoch_valid),
      .newest_epoch       (epoch.newest_epoch),
      .oldest_epoch       (epoch.oldest_epoch),
      .current_epoch      (epoch.current_epoch),
      .capture_running    (epoch.running),
      .capture_gap        (epoch.gap),
      .pin_valid          (epoch.pin_valid),
      .pin_epoch          (epoch.pin_epoch),
      .detect_job_start   (detect.job_start),
      .detect_ratio       (detect.ratio),
      .detect_job_finish  (detect.job_finish),
      .detect_result_valid(detect.result_valid),
      .detect_peak_mant   (detect.peak_mant),
      .detect_peak_index  (detect.peak_index),
      .detect_peak_cell   (detect.peak_cell),
      .detect_second_mant (detect.second_mant),
      .detect_second_index(detect.second_index),
      .detect_floor_mant  (detect.floor_mant),
      .detect_power_exp   (detect.power_exp),
      .detect_detected    (detect.detected),
      .detect_saturated   (detect.saturated),
      .detect_zero_power  (detect.zero_power),
      .tag_flush          (tag_flush),
      .cover_start        (cover_start),
      .cover_epoch        (cover_epoch),
      .cover_length       (cover_length),
      .setup_busy         (setup_busy),
      .setup_done         (setup_done),
      .group_covered      (group_covered),
      .go                 (go),
      .halt               (halt),
      .blocks             (blocks),
      .start_epoch        (start_epoch),
      .centre_freq        (centre_freq),
      .chip_buffer        (chip_buffer),
      .loop_finished      (loop_finished),
      .loop_saturated     (loop_saturated),
      .loop_final_started (loop_final_started),
      .loop_final_firing  (loop_final_firing),
      .loop_chip_release  (loop_chip_release)
  );

  // ---------------------------------------------------------------------------
  // Search loop and transform issue
  // ---------------------------------------------------------------------------
  aq_seq_loop #(
      .WIDEBAND(WIDEBAND)
  ) u_loop (
      .clk                (clk),
      .rst_n              (rst_n),
      .go                 (go),
      .halt               (halt),
      .blocks             (blocks),
      .start_epoch        (start_epoch),
      .centre_freq        (centre_freq),
      .chip_buffer        (chip_buffer),
      .finished           (loop_finished),
      .saturated          (loop_saturated),
      .final_started      (loop_final_started),
      .final_firing       (loop_final_firing),
      .chip_release       (loop_chip_release),
      .setup_start        (loop_setup_start),
      .setup_epoch        (loop_setup_epoch),
      .setup_length       (loop_setup_length),
      .setup_offset       (loop_setup_offset),
      .setup_centre       (loop_setup_centre),
      .setup_keep_both    (loop_setup_keep_both),
      .setup_busy         (setup_busy),
      .setup_done         (setup_done),
      .group_slot         (group_slot),
      .group_miss         (group_miss),
      .write_valid        (write_valid),
      .write_slot         (write_slot),
      .write_epoch        (write_epoch),
      .write_offset       (write_offset),
      .write_centre       (write_centre),
      .xf_ready           (xf.ready),
      .xf_start           (xf.start),
      .xf_in_shift        (xf.in_shift),
      .xf_in_exp          (xf.in_exp),
      .xf_done            (xf.done),
      .xf_done_sat        (xf.done_sat),
      .replica_start      (replica.start),
      .replica_kind       (replica.kind),
      .replica_epoch      (replica.epoch),
      .replica_offset     (replica.offset),
      .replica_centre     (replica.centre_freq),
      .replica_chip_buffer(replica.chip_buffer),
      .replica_ready      (replica.ready),
      .replica_src_shift  (replica.src_shift),
      .replica_src_exp    (replica.src_exp),
      .store_arm          (store.arm),
      .store_arm_code     (store.arm_code),
      .store_arm_slot     (store.arm_slot),
      .store_read_start   (store.read_start),
      .store_read_slot    (store.read_slot),
      .store_read_shift   (store.read_shift),
      .store_ready        (store.ready),
      .store_src_shift    (store.src_shift),
      .store_src_exp      (store.src_exp),
      .store_read_sat     (store.read_sat),
      .context_valid      (detect.context_valid),
      .doppler_cell       (detect.doppler_cell),
      .acc_slot           (detect.acc_slot),
      .first_block        (detect.first_block),
      .last_block         (detect.last_block),
      .detect_ready       (detect.ready),
      .source_kind        (source_kind)
  );

  // ---------------------------------------------------------------------------
  // Slot tags
  // ---------------------------------------------------------------------------
  // The job module uses the setup port only before the loop starts, so the
  // request that is present selects the fields.
  assign setup_start     = cover_start || loop_setup_start;
  assign setup_epoch     = cover_start ? cover_epoch : loop_setup_epoch;
  assign setup_length    = cover_start ? cover_length : loop_setup_length;
  assign setup_offset    = cover_start ? 1'b0 : loop_setup_offset;
  assign setup_centre    = cover_start ? centre_freq : loop_setup_centre;
  assign setup_keep_both = cover_start ? 1'b1 : loop_setup_keep_both;

  aq_seq_slots #(
      .WIDEBAND(WIDEBAND)
  ) u_slots (
      .clk            (clk),
      .rst_n          (rst_n),
      .flush          (tag_flush),
      .setup_start    (setup_start),
      .setup_epoch    (setup_epoch),
      .setup_length   (setup_length),
      .setup_offset   (setup_offset),
      .setup_centre   (setup_centre),
      .setup_keep_both(setup_keep_both),
      .setup_busy     (setup_busy),
      .setup_done     (setup_done),
      .group_slot     (group_slot),
      .group_miss     (group_miss),
      .group_covered  (group_covered),
      .write_valid    (write_valid),
      .write_slot     (write_slot),
      .write_epoch    (write_epoch),
      .write_offset   (write_offset),
      .write_centre   (write_centre)
  );

endmodule
