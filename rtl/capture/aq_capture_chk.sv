// =============================================================================
// aq_capture_chk.sv  Residency, pinning and snapshot port assertions
// =============================================================================

module aq_capture_chk
  import aq_pkg::*;
#(
    parameter bit WIDEBAND = 1'b0
) (
    input logic clk,
    input logic rst_n,

    // window and events
    input logic               running,
    input logic               epoch_valid,
    input logic [EPOCH_W-1:0] newest_epoch,
    input logic [EPOCH_W-1:0] oldest_epoch,
    input logic               done_event,
    input logic               overflow_event,
    input logic               gap_event,
    input logic               overrun_event,
    input logic               gap,

    // one-shot length
    input logic                    start,
    input logic                    control,
    input logic [CAP_BLOCKS_W-1:0] one_shot_blocks,

    // pin
    input logic               pin_valid,
    input logic [EPOCH_W-1:0] pin_epoch,

    // snapshot port and RAM
    input logic                   snap_req,
    input logic [SNAP_ADDR_W-1:0] snap_addr,
    input logic                   snap_gnt,
    input logic                   snap_rvalid,
    input logic                   write_valid,
    input logic [SNAP_ADDR_W-1:0] write_addr,
    input logic                   ram_en,
    input logic                   ram_we,
    input logic [SNAP_ADDR_W-1:0] ram_addr,
    input logic [ AXI_DATA_W-1:0] ram_wr_data,

    // writer decisions
    input logic one_shot,
    input logic writing,
    input logic pause,
    input logic rewrite,
    input logic complete,
    input logic live,
    input logic cut_word,
    input logic block_word,
    input logic end_word,
    input logic tail_next
);

  localparam int POINTS = points_of(n1_of(WIDEBAND), R5_DIGITS_FULL);
  localparam int RING_BLOCKS = ring_blocks_of(WIDEBAND);
  localparam int SNAP_WORDS = snapshot_words_of(WIDEBAND);
  localparam int WORD_SHIFT = $clog2(samples_per_word_of(WIDEBAND));
  localparam int RING_SLOT_W = $clog2(RING_BLOCKS);
  localparam int TAKEN_W = CAP_BLOCKS_W + 1;

  // Clocks from a pin change until every snapshot write honours it
  localparam int PIN_SETTLE = 3;

  // ---------------------------------------------------------------------------
  // Residency window
  // ---------------------------------------------------------------------------
  logic [EPOCH_W-1:0] window_span;

  assign window_span = newest_epoch - oldest_epoch;

  window_within_ring :
  assert property (@(posedge clk) disable iff (!rst_n)
    epoch_valid |-> window_span <= RING_BLOCKS - 2);

  window_opens_on_one_block :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      epoch_valid
  ) |-> newest_epoch == oldest_epoch);

  newest_steps_by_one :
  assert property (@(posedge clk) disable iff (!rst_n) epoch_valid && $past(
      epoch_valid
  ) |-> newest_epoch == $past(
      newest_epoch
  ) || newest_epoch == $past(
      newest_epoch
  ) + 1'b1);

  oldest_steps_by_one :
  assert property (@(posedge clk) disable iff (!rst_n) epoch_valid && $past(
      epoch_valid
  ) |-> oldest_epoch == $past(
      oldest_epoch
  ) || oldest_epoch == $past(
      oldest_epoch
  ) + 1'b1);

  window_idle_while_stopped :
  assert property (@(posedge clk) disable iff (!rst_n) !$past(
      running
  ) && !running |-> $stable(
      newest_epoch
  ) && $stable(
      oldest_epoch
  ));

  // ---------------------------------------------------------------------------
  // One-shot length
  // ---------------------------------------------------------------------------
  // Blocks taken into the window since it was last cleared. The count holds at
  // its largest value, so that a long continuous run cannot wrap it.
  logic [CAP_BLOCKS_W-1:0] shot_target;
  logic                    valid_seen;
  logic [     EPOCH_W-1:0] newest_seen;
  logic                    block_taken;
  logic [     TAKEN_W-1:0] taken;
  logic [     TAKEN_W-1:0] taken_base;
  logic [     TAKEN_W-1:0] taken_now;

  assign block_taken = epoch_valid && (!valid_seen || newest_epoch != newest_seen);
  assign taken_base  = gap ? '0 : taken;
  assign taken_now   = (block_taken && taken_base != '1) ? taken_base + 1'b1 : taken_base;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      shot_target <= '0;
      valid_seen  <= 1'b0;
      newest_seen <= '0;
      taken       <= '0;
    end else begin
      if (start) begin
        shot_target <= one_shot_blocks;
      end
      valid_seen  <= epoch_valid;
      newest_seen <= newest_epoch;
      taken       <= taken_now;
    end
  end

  one_shot_within_k :
  assert property (@(posedge clk) disable iff (!rst_n)
    running && one_shot |-> taken_now < TAKEN_W'(shot_target));

  one_shot_ends_at_k :
  assert property (@(posedge clk) disable iff (!rst_n) $fell(
      running
  ) && one_shot && !$past(
      control
  ) |-> taken_now == TAKEN_W'(shot_target));

  // ---------------------------------------------------------------------------
  // Pin
  // ---------------------------------------------------------------------------
  // A word of slot s spans the samples of s and, in the narrowband build, the
  // word at either end may be shared with the neighbouring slot.
  logic [            2:0] pin_age;
  logic [    EPOCH_W-1:0] pin_epoch_seen;
  logic [RING_SLOT_W-1:0] pin_slot;
  logic [           31:0] pin_first_word;
  logic [           31:0] pin_last_word;
  logic                   pin_resident;
  logic [            1:0] pin_resident_past;
  logic                   pin_resident_at_write;
  logic                   pin_protected;
  logic [    EPOCH_W-1:0] pin_offset;

  assign pin_slot       = pin_epoch[RING_SLOT_W-1:0];
  assign pin_first_word = (32'(pin_slot) * POINTS) >> WORD_SHIFT;
  assign pin_last_word  = ((32'(pin_slot) + 1) * POINTS - 1) >> WORD_SHIFT;
  assign pin_offset     = pin_epoch - oldest_epoch;
  assign pin_resident   = epoch_valid && pin_offset <= window_span;

  // Judge each RAM write against the window of its decision clock, two clocks
  // earlier. The window already holds a block while its last word is on the
  // way to the RAM, and that write must not count as one into a resident block.
  logic [1:0] rewrite_past;
  logic [1:0] complete_past;
  logic       rewrite_at_write;
  logic       complete_at_write;

  always_ff @(posedge clk) begin
    pin_resident_past <= {pin_resident_past[0], pin_resident};
    rewrite_past      <= {rewrite_past[0], rewrite};
    complete_past     <= {complete_past[0], complete};
  end

  assign pin_resident_at_write = pin_resident_past[1];
  assign rewrite_at_write      = rewrite_past[1];
  assign complete_at_write     = complete_past[1];

  // A block that was resident once the pin settled stays protected for as
  // long as the pin holds, also across a restart that drops it from the window
  always_ff @(posedge clk) begin
    pin_epoch_seen <= pin_epoch;
    if (!rst_n || !pin_valid || pin_epoch_seen != pin_epoch) begin
      pin_age       <= '0;
      pin_protected <= 1'b0;
    end else begin
      if (pin_age != '1) begin
        pin_age <= pin_age + 1'b1;
      end
      if (int'(pin_age) >= PIN_SETTLE - 1 && pin_resident_at_write) begin
        pin_protected <= 1'b1;
      end
    end
  end

  // The last word of the newest block is written again with the next block's
  // first samples. rewrite_keeps_block checks that it keeps the samples of
  // its own block.
  pin_respected :
  assert property (@(posedge clk) disable iff (!rst_n)
    pin_valid && (pin_protected || (int'(pin_age) >= PIN_SETTLE && pin_resident_at_write)) &&
      ram_en && ram_we |->
      32'(ram_addr) < pin_first_word || 32'(ram_addr) > pin_last_word ||
      (rewrite_at_write && 32'(ram_addr) == pin_last_word && pin_epoch == newest_epoch));

  // ---------------------------------------------------------------------------
  // Second write of a block's last word
  // ---------------------------------------------------------------------------
  // The write that completes a block is kept, with the bits of the block's own
  // samples in that word
  logic [SNAP_ADDR_W-1:0] end_addr;
  logic [ AXI_DATA_W-1:0] end_data;
  logic [ AXI_DATA_W-1:0] end_mask;
  logic                   end_seen;
  logic [RING_SLOT_W-1:0] newest_slot;
  logic [           31:0] end_samples;

  assign newest_slot = newest_epoch[RING_SLOT_W-1:0];
  assign end_samples = ((32'(newest_slot) + 1) * POINTS) % (2 ** WORD_SHIFT);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      end_seen <= 1'b0;
    end else if (ram_en && ram_we && complete_at_write) begin
      end_seen <= 1'b1;
      end_addr <= ram_addr;
      end_data <= ram_wr_data;
      end_mask <= (end_samples == 0) ? '1 : ~('1 << (end_samples * (AXI_DATA_W >> WORD_SHIFT)));
    end
  end

  rewrite_keeps_block :
  assert property (@(posedge clk) disable iff (!rst_n)
    ram_en && ram_we && rewrite_at_write |->
      end_seen && ram_addr == end_addr && (ram_wr_data & end_mask) == (end_data & end_mask));

  // ---------------------------------------------------------------------------
  // Words cut at a block end
  // ---------------------------------------------------------------------------
  // A cut word is the block's last word, or the one before it when the tail
  // word follows
  cut_word_ends_block :
  assert property (@(posedge clk) disable iff (!rst_n)
    cut_word && block_word |-> end_word || tail_next);

  cut_word_never_repeats :
  assert property (@(posedge clk) disable iff (!rst_n) cut_word && live |-> block_word);

  if (WIDEBAND) begin : gen_wideband_cut
    no_cut_word_in_wideband :
    assert property (@(posedge clk) disable iff (!rst_n) !cut_word);
  end

  pinned_block_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
    pin_valid && pin_protected && epoch_valid && $past(
      epoch_valid
  ) && $past(
      pin_resident
  ) |-> pin_resident);

  // ---------------------------------------------------------------------------
  // Snapshot port
  // ---------------------------------------------------------------------------
  grant_needs_request :
  assert property (@(posedge clk) disable iff (!rst_n) snap_gnt |-> snap_req);

  grant_when_free :
  assert property (@(posedge clk) disable iff (!rst_n) snap_req && !write_valid |-> snap_gnt);

  write_wins_port :
  assert property (@(posedge clk) disable iff (!rst_n) write_valid |-> !snap_gnt);

  read_data_at_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
    snap_gnt |-> ##SNAP_READ_LATENCY snap_rvalid);

  read_data_only_after_grant :
  assert property (@(posedge clk) disable iff (!rst_n) snap_rvalid |-> $past(
      snap_gnt, SNAP_READ_LATENCY
  ));

  read_address_in_ring :
  assert property (@(posedge clk) disable iff (!rst_n) snap_req |-> int'(snap_addr) < SNAP_WORDS);

  write_address_in_ring :
  assert property (@(posedge clk) disable iff (!rst_n)
    write_valid |-> int'(write_addr) < SNAP_WORDS);

  write_only_while_running :
  assert property (@(posedge clk) disable iff (!rst_n) write_valid |-> $past(running));

  ram_access_follows_port :
  assert property (@(posedge clk) disable iff (!rst_n) ram_en |-> $past(
      write_valid
  ) || $past(
      snap_gnt
  ));

  // ---------------------------------------------------------------------------
  // Events
  // ---------------------------------------------------------------------------
  events_one_hot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {done_event, overflow_event, gap_event, overrun_event}
  ));

  done_is_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) done_event |=> !done_event);

  overflow_is_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) overflow_event |=> !overflow_event);

  gap_is_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) gap_event |=> !gap_event);

  overrun_is_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) overrun_event |=> !overrun_event);

  // ---------------------------------------------------------------------------
  // Cover points
  // ---------------------------------------------------------------------------
  capture_mode_e mode_now;
  capture_mode_e mode_before;

  assign mode_now = !running ? CAP_STOP : (one_shot ? CAP_ONE_SHOT : CAP_CONTINUOUS);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mode_before <= CAP_STOP;
    end else begin
      mode_before <= mode_now;
    end
  end

  // Modes
  cp_capture_mode_stop :
  cover property (@(posedge clk) disable iff (!rst_n)
    mode_now == CAP_STOP && mode_before != CAP_STOP);

  cp_capture_mode_continuous :
  cover property (@(posedge clk) disable iff (!rst_n) mode_now == CAP_CONTINUOUS);

  cp_capture_mode_one_shot :
  cover property (@(posedge clk) disable iff (!rst_n) mode_now == CAP_ONE_SHOT);

  // Changes between modes
  cp_capture_stop_to_continuous :
  cover property (@(posedge clk) disable iff (!rst_n)
    mode_before == CAP_STOP && mode_now == CAP_CONTINUOUS);

  cp_capture_stop_to_one_shot :
  cover property (@(posedge clk) disable iff (!rst_n)
    mode_before == CAP_STOP && mode_now == CAP_ONE_SHOT);

  cp_capture_continuous_to_stop :
  cover property (@(posedge clk) disable iff (!rst_n)
    mode_before == CAP_CONTINUOUS && mode_now == CAP_STOP);

  cp_capture_continuous_to_one_shot :
  cover property (@(posedge clk) disable iff (!rst_n)
    mode_before == CAP_CONTINUOUS && mode_now == CAP_ONE_SHOT);

  cp_capture_one_shot_to_stop :
  cover property (@(posedge clk) disable iff (!rst_n)
    mode_before == CAP_ONE_SHOT && mode_now == CAP_STOP);

  cp_capture_one_shot_to_continuous :
  cover property (@(posedge clk) disable iff (!rst_n)
    mode_before == CAP_ONE_SHOT && mode_now == CAP_CONTINUOUS);

  // Pin and overrun
  cp_capture_pin_abandons_block :
  cover property (@(posedge clk) disable iff (!rst_n) writing && pause);

  cp_capture_overrun :
  cover property (@(posedge clk) disable iff (!rst_n) overrun_event);

  cp_capture_gap :
  cover property (@(posedge clk) disable iff (!rst_n) gap_event);

endmodule

bind aq_capture aq_capture_chk #(
    .WIDEBAND(WIDEBAND)
) u_aq_capture_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .running        (running),
    .epoch_valid    (epoch_valid),
    .newest_epoch   (newest_epoch),
    .oldest_epoch   (oldest_epoch),
    .done_event     (done_event),
    .overflow_event (overflow_event),
    .gap_event      (gap_event),
    .overrun_event  (overrun_event),
    .gap            (gap),
    .start          (u_writer.start_now),
    .control        (u_writer.control_now),
    .one_shot_blocks(ctl.one_shot_blocks),
    .pin_valid      (epoch.pin_valid),
    .pin_epoch      (epoch.pin_epoch),
    .snap_req       (snap.req),
    .snap_addr      (snap.addr),
    .snap_gnt       (snap.gnt),
    .snap_rvalid    (snap.rvalid),
    .write_valid    (write_valid),
    .write_addr     (write_addr),
    .ram_en         (ram_en),
    .ram_we         (ram_we),
    .ram_addr       (ram_addr),
    .ram_wr_data    (ram_wr_data),
    .one_shot       (u_writer.one_shot),
    .writing        (u_writer.writing_now),
    .pause          (u_writer.pause_now),
    .rewrite        (u_writer.rewrite_now),
    .complete       (u_writer.complete_now),
    .live           (u_writer.live),
    .cut_word       (u_writer.accepted && u_writer.held_partial),
    .block_word     (u_writer.in_block),
    .end_word       (u_writer.end_word),
    .tail_next      (u_writer.tail_next)
);
