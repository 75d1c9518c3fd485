// =============================================================================
// aq_replica_fetch_chk.sv  Fetch latency, tag and credit assertions
// =============================================================================

module aq_replica_fetch_chk
  import aq_pkg::*;
#(
    parameter int DEPTH,
    parameter int SNAP_LATENCY,
    parameter int CHIP_LATENCY
) (
    input logic clk,
    input logic rst_n,

    // requests
    input logic                     code_words,
    input logic                     request_valid,
    input logic [$clog2(LANES)-1:0] request_lane,
    input logic                     request_taken,
    input logic                     snap_req,
    input logic                     snap_gnt,
    input logic                     snap_rvalid,

    // lanes
    input logic [LANES-1:0]                      fifo_push,
    input logic [LANES-1:0][$clog2(DEPTH+1)-1:0] fifo_count,
    input logic [LANES-1:0][$clog2(DEPTH+1)-1:0] reserved
);

  localparam int TAG_DEPTH = SNAP_LATENCY > CHIP_LATENCY ? SNAP_LATENCY : CHIP_LATENCY;

  if (SNAP_LATENCY < 1) begin : gen_latency_check
    $error("aq_replica_fetch needs SNAP_LATENCY >= 1");
  end

  // ---------------------------------------------------------------------------
  // Snapshot latency
  // ---------------------------------------------------------------------------
  snapshot_data_at_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
    snap_req && snap_gnt |-> ##SNAP_LATENCY snap_rvalid);

  snapshot_data_only_when_due :
  assert property (@(posedge clk) disable iff (!rst_n) snap_rvalid |-> $past(
      snap_req && snap_gnt, SNAP_LATENCY
  ));

  // ---------------------------------------------------------------------------
  // Lane tags
  // ---------------------------------------------------------------------------
  // Words come back in request order, so the lane of every returning word is
  // the oldest lane still due. A ring of lanes stands in for the tag line.
  localparam int RING_SLOTS = TAG_DEPTH + 1;
  localparam int RING_W = $clog2(RING_SLOTS);
  localparam int LANE_W = $clog2(LANES);

  logic [LANE_W-1:0] due_lanes          [RING_SLOTS];
  logic [RING_W-1:0] due_head;
  logic [RING_W-1:0] due_tail;
  int                due_end;
  int                due_count;
  logic [LANE_W-1:0] due_lane;
  int                outstanding        [     LANES];
  logic              in_flight_too_many;
  logic              credits_mismatch;
  logic              credits_over_depth;

  assign due_end  = int'(due_head) + due_count;
  assign due_tail = RING_W'(due_end >= RING_SLOTS ? due_end - RING_SLOTS : due_end);
  assign due_lane = due_lanes[due_head];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      due_head  <= '0;
      due_count <= 0;
      for (int j = 0; j < LANES; j++) begin
        outstanding[j] <= 0;
      end
    end else begin
      if (request_taken) begin
        due_lanes[due_tail] <= request_lane;
      end
      if (fifo_push != '0) begin
        due_head <= due_head == RING_W'(RING_SLOTS - 1) ? '0 : due_head + 1'b1;
      end
      due_count <= due_count + int'(request_taken) - int'(fifo_push != '0);
      for (int j = 0; j < LANES; j++) begin
        outstanding[j] <= outstanding[j] + int'(request_taken && int'(request_lane) == j) -
            int'(fifo_push[j]);
      end
    end
  end

  return_to_oldest_lane :
  assert property (@(posedge clk) disable iff (!rst_n)
    fifo_push != '0 |-> due_count > 0 && fifo_push == (LANES'(1) << due_lane));

  // The tag line holds one request per clock of the source's latency
  assign in_flight_too_many = due_count > (code_words ? CHIP_LATENCY : SNAP_LATENCY);

  tags_within_line :
  assert property (@(posedge clk) disable iff (!rst_n) !in_flight_too_many);

  // ---------------------------------------------------------------------------
  // Credits
  // ---------------------------------------------------------------------------
  // A lane's credits are its held words, its words in flight and the word
  // waiting in the request register
  always_comb begin
    credits_mismatch   = 1'b0;
    credits_over_depth = 1'b0;
    for (int j = 0; j < LANES; j++) begin
      if (int'(reserved[j]) != int'(fifo_count[j]) + outstanding[j] +
          int'(request_valid && int'(request_lane) == j)) begin
        credits_mismatch = 1'b1;
      end
      if (int'(reserved[j]) > DEPTH) begin
        credits_over_depth = 1'b1;
      end
    end
  end

  credits_cover_words :
  assert property (@(posedge clk) disable iff (!rst_n) !credits_mismatch);

  credits_within_depth :
  assert property (@(posedge clk) disable iff (!rst_n) !credits_over_depth);

endmodule

bind aq_replica_fetch aq_replica_fetch_chk #(
    .DEPTH       (DEPTH),
    .SNAP_LATENCY(SNAP_LATENCY),
    .CHIP_LATENCY(CHIP_LATENCY)
) u_aq_replica_fetch_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .code_words   (code_words),
    .request_valid(request_valid),
    .request_lane (request_lane),
    .request_taken(request_taken),
    .snap_req     (snap.req),
    .snap_gnt     (snap.gnt),
    .snap_rvalid  (snap.rvalid),
    .fifo_push    (fifo_push),
    .fifo_count   (fifo_count),
    .reserved     (reserved)
);
