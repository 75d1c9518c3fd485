// =============================================================================
// aq_spectrum_store_chk.sv  Assertions for aq_spectrum_store
// =============================================================================

module aq_spectrum_store_chk
  import aq_pkg::*;
#(
    parameter bit WIDEBAND  = 1'b0,
    parameter int R5_DIGITS = R5_DIGITS_FULL,
    localparam int POINTS   = points_of(n1_of(WIDEBAND), R5_DIGITS),
    localparam int BEATS    = POINTS / LANES,
    localparam int INDEX_W  = $clog2(BEATS),
    localparam int ROTATE_W = 3
) (
    input logic clk,
    input logic rst_n,

    // command port
    input logic                          arm,
    input logic                          read_start,
    input logic signed [BIN_SHIFT_W-1:0] read_shift,
    input logic                          ready,

    // transform and lanes
    input logic               done,
    input logic               wr_valid,
    input logic [INDEX_W-1:0] wr_index,
    input logic               rd_valid,
    input logic [INDEX_W-1:0] rd_index,

    // internal
    input logic                           write_armed,
    input logic                           write_pending,
    input logic                           write_beat,
    input logic                           read_issue,
    input logic                           reading,
    input logic                           bank_data_valid,
    input logic [LANES-1:0][ROTATE_W-1:0] bank_of_lane,
    input logic                           scan_issue,
    input logic                           scan_busy,
    input logic [LANES-1:0]               product_overflow,
    input logic                           stored_clip
);

  localparam int COUNT_W = $clog2(BEATS + 1);
  localparam int MAX_BIN_SHIFT = 10;

  // ---------------------------------------------------------------------------
  // Beat bookkeeping
  // ---------------------------------------------------------------------------
  logic               read_open;
  logic [COUNT_W-1:0] read_beats;
  logic [COUNT_W-1:0] write_beats;
  logic [  BEATS-1:0] write_seen;
  logic               bank_conflict;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_open   <= 1'b0;
      read_beats  <= '0;
      write_beats <= '0;
      write_seen  <= '0;
    end else begin
      if (read_start) begin
        read_open  <= 1'b1;
        read_beats <= '0;
      end else if (rd_valid) begin
        read_beats <= read_beats + 1'b1;
        if (read_beats == COUNT_W'(BEATS - 1)) read_open <= 1'b0;
      end
      if (arm) begin
        write_beats <= '0;
        write_seen  <= '0;
      end else if (write_armed && wr_valid) begin
        write_beats          <= write_beats + 1'b1;
        write_seen[wr_index] <= 1'b1;
      end
    end
  end

  always_comb begin
    bank_conflict = 1'b0;
    for (int lane = 0; lane < LANES; lane++) begin
      if (int'(bank_of_lane[lane]) >= LANES) bank_conflict = 1'b1;
      for (int other = lane + 1; other < LANES; other++) begin
        if (bank_of_lane[lane] == bank_of_lane[other]) bank_conflict = 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Commands
  // ---------------------------------------------------------------------------
  arm_when_ready :
  assert property (@(posedge clk) disable iff (!rst_n) arm |-> ready);

  read_when_ready :
  assert property (@(posedge clk) disable iff (!rst_n) read_start |-> ready);

  arm_or_read :
  assert property (@(posedge clk) disable iff (!rst_n) !(arm && read_start));

  read_shift_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    read_start |-> int'(read_shift) >= -MAX_BIN_SHIFT && int'(read_shift) <= MAX_BIN_SHIFT);

  // ---------------------------------------------------------------------------
  // Reads and writes never overlap
  // ---------------------------------------------------------------------------
  single_port_access :
  assert property (@(posedge clk) disable iff (!rst_n) !((read_start || read_issue) && write_beat));

  no_write_while_reading :
  assert property (@(posedge clk) disable iff (!rst_n) reading |-> !write_pending);

  // ---------------------------------------------------------------------------
  // Beats
  // ---------------------------------------------------------------------------
  // Five distinct banks feed the five lanes of every read
  no_bank_conflict :
  assert property (@(posedge clk) disable iff (!rst_n) bank_data_valid |-> !bank_conflict);

  // A scan never shares the banks with a read or a write
  scan_alone :
  assert property (@(posedge clk) disable iff (!rst_n)
    scan_busy |-> !write_beat && !read_start && !read_issue && !arm && !write_pending);

  scan_issue_in_scan :
  assert property (@(posedge clk) disable iff (!rst_n) scan_issue |-> scan_busy);

  // The pair tops bound every product, so the scaled product never leaves
  // the lane format
  product_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) rd_valid |-> !(|product_overflow));

  read_index_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    rd_valid |-> read_open && int'(rd_index) == int'(read_beats));

  // The property reads one bit of the vector. The wire is kept public, so the
  // simulator samples that bit alone and not the whole vector in every time step.
  logic write_seen_at_index  /* verilator public_flat_rd */;
  assign write_seen_at_index = write_seen[wr_index];

  read_without_bubbles :
  assert property (@(posedge clk) disable iff (!rst_n)
    rd_valid && rd_index != INDEX_W'(BEATS - 1) |=> rd_valid);

  read_beats_per_command :
  assert property (@(posedge clk) disable iff (!rst_n) read_start |-> !read_open);

  write_index_once :
  assert property (@(posedge clk) disable iff (!rst_n)
    write_armed && wr_valid && !arm |-> int'(wr_index) < BEATS && !write_seen_at_index);

  write_beats_before_done :
  assert property (@(posedge clk) disable iff (!rst_n)
    done && write_pending |-> !write_armed && write_beats == COUNT_W'(BEATS));

  // ---------------------------------------------------------------------------
  // Cover points
  // ---------------------------------------------------------------------------
  cp_store_component_clipped :
  cover property (@(posedge clk) disable iff (!rst_n) write_beat && stored_clip);

endmodule

bind aq_spectrum_store aq_spectrum_store_chk #(
    .WIDEBAND (WIDEBAND),
    .R5_DIGITS(R5_DIGITS)
) u_aq_spectrum_store_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .arm             (cmd.arm),
    .read_start      (cmd.read_start),
    .read_shift      (cmd.read_shift),
    .ready           (cmd.ready),
    .done            (xf.done),
    .wr_valid        (wr_lane.valid),
    .wr_index        (wr_lane.index),
    .rd_valid        (rd_lane.valid),
    .rd_index        (rd_lane.index),
    .write_armed     (write_armed),
    .write_pending   (write_pending),
    .write_beat      (write_beat),
    .read_issue      (read_issue),
    .reading         (reading),
    .bank_data_valid (read_valid[2]),
    .bank_of_lane    (bank_of_lane),
    .scan_issue      (scan_issue),
    .scan_busy       (scan_busy),
    .product_overflow(product_overflow),
    .stored_clip     (|narrow_clip)
);
