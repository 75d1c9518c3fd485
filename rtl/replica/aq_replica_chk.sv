// =============================================================================
// aq_replica_chk.sv  Replica command, lane and fetch assertions
// =============================================================================

module aq_replica_chk
  import aq_pkg::*;
#(
    parameter bit WIDEBAND = 1'b0
) (
    input logic clk,
    input logic rst_n,

    // command
    input logic                                               cmd_start,
    input xform_kind_e                                        cmd_kind,
    input logic                                               cmd_ready,
    input logic        [$clog2(ring_blocks_of(WIDEBAND))-1:0] cmd_slot,
    input logic                                               cmd_chip_buffer,

    // lanes
    input logic                                                                  lane_valid,
    input logic [$clog2(points_of(n1_of(WIDEBAND), R5_DIGITS_FULL) / LANES)-1:0] lane_index,

    // snapshot reads
    input logic                   snap_req,
    input logic [SNAP_ADDR_W-1:0] snap_addr,
    input logic                   snap_gnt,
    input logic                   snap_rvalid,

    // fetch internals
    input logic                                           chip_read_en,
    input logic [$clog2(2 * chip_words_of(WIDEBAND))-1:0] chip_read_addr,
    input logic                                           request_valid,
    input logic [                                    1:0] return_valid,
    input logic [                              LANES-1:0] fifo_push,
    input logic [                              LANES-1:0] fifo_ready,
    input logic [                              LANES-1:0] head_valid,
    input logic                                           reserved_none
);

  localparam int POINTS = points_of(n1_of(WIDEBAND), R5_DIGITS_FULL);
  localparam int BEATS = POINTS / LANES;
  localparam int INDEX_W = $clog2(BEATS);
  localparam int WORD_SHIFT = $clog2(samples_per_word_of(WIDEBAND));
  localparam int CHIP_WORDS = chip_words_of(WIDEBAND);

  // ---------------------------------------------------------------------------
  // Command tracking
  // ---------------------------------------------------------------------------
  logic             running;
  logic             data_command;
  logic [     31:0] block_first_word;
  logic [     31:0] block_last_word;
  logic             chip_buffer;
  logic [INDEX_W:0] beats_seen;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      running    <= 1'b0;
      beats_seen <= '0;
    end else begin
      if (cmd_start && cmd_ready) begin
        running    <= 1'b1;
        beats_seen <= '0;
      end else if (cmd_ready) begin
        running <= 1'b0;
      end
      if (lane_valid) begin
        beats_seen <= beats_seen + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (cmd_start && cmd_ready) begin
      data_command     <= (cmd_kind == XF_DATA);
      chip_buffer      <= cmd_chip_buffer;
      block_first_word <= (32'(cmd_slot) * POINTS) >> WORD_SHIFT;
      block_last_word  <= ((32'(cmd_slot) + 1) * POINTS - 1) >> WORD_SHIFT;
    end
  end

  start_only_when_ready :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_start |-> cmd_ready);

  start_kind_is_source :
  assert property (@(posedge clk) disable iff (!rst_n)
    cmd_start |-> cmd_kind == XF_CODE || cmd_kind == XF_DATA);

  // ---------------------------------------------------------------------------
  // Lane beats
  // ---------------------------------------------------------------------------
  beat_only_while_running :
  assert property (@(posedge clk) disable iff (!rst_n) lane_valid |-> running && !cmd_ready);

  beat_index_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    lane_valid |-> {1'b0, lane_index} == beats_seen);

  all_beats_before_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
    running && cmd_ready |-> beats_seen == (INDEX_W + 1)'(BEATS));

  ready_after_last_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
    lane_valid && lane_index == INDEX_W'(BEATS - 1) |=> cmd_ready);

  // ---------------------------------------------------------------------------
  // Snapshot and chip reads
  // ---------------------------------------------------------------------------
  snapshot_read_only_for_data :
  assert property (@(posedge clk) disable iff (!rst_n)
    snap_req |-> running && !cmd_ready && data_command);

  snapshot_read_in_block :
  assert property (@(posedge clk) disable iff (!rst_n)
    snap_req |-> 32'(snap_addr) >= block_first_word && 32'(snap_addr) <= block_last_word);

  snapshot_request_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    snap_req && !snap_gnt |=> snap_req && $stable(
      snap_addr
  ));

  snapshot_data_expected :
  assert property (@(posedge clk) disable iff (!rst_n) snap_rvalid |-> running && data_command);

  chip_read_only_for_code :
  assert property (@(posedge clk) disable iff (!rst_n)
    chip_read_en |-> running && !cmd_ready && !data_command);

  chip_read_of_commanded_buffer :
  assert property (@(posedge clk) disable iff (!rst_n)
    chip_read_en |-> int'(chip_read_addr) >= (chip_buffer ? CHIP_WORDS : 0) &&
      int'(chip_read_addr) < (chip_buffer ? 2 * CHIP_WORDS : CHIP_WORDS));

  // ---------------------------------------------------------------------------
  // Prefetch
  // ---------------------------------------------------------------------------
  lane_fifo_never_full :
  assert property (@(posedge clk) disable iff (!rst_n) (fifo_push & ~fifo_ready) == '0);

  idle_when_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
    cmd_ready |-> !request_valid && return_valid == '0 && reserved_none && head_valid == '0);

endmodule

bind aq_replica aq_replica_chk #(
    .WIDEBAND(WIDEBAND)
) u_aq_replica_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .cmd_start      (cmd.start),
    .cmd_kind       (cmd.kind),
    .cmd_ready      (cmd.ready),
    .cmd_slot       (cmd.epoch[$clog2(ring_blocks_of(WIDEBAND))-1:0]),
    .cmd_chip_buffer(cmd.chip_buffer),
    .lane_valid     (lane.valid),
    .lane_index     (lane.index),
    .snap_req       (snap.req),
    .snap_addr      (snap.addr),
    .snap_gnt       (snap.gnt),
    .snap_rvalid    (snap.rvalid),
    .chip_read_en   (u_fetch.chip_read_en),
    .chip_read_addr (u_fetch.chip_read_addr),
    .request_valid  (u_fetch.request_valid),
    .return_valid   (u_fetch.return_valid),
    .fifo_push      (u_fetch.fifo_push),
    .fifo_ready     (u_fetch.fifo_ready),
    .head_valid     (u_fetch.head_valid),
    .reserved_none  (u_fetch.reserved == '0)
);
