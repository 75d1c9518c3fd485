// =============================================================================
// aq_capture.sv  Sample capture into the snapshot ring
// =============================================================================

module aq_capture
  import aq_pkg::*;
#(
    parameter bit WIDEBAND = 1'b0
) (
    input logic clk,
    input logic rst_n,
    input logic fe_clk,
    input logic fe_rst_n,

    // front-end samples
    input logic       fe_valid,
    input logic [7:0] fe_data,

    aq_capture_ctl_if.capture ctl,
    aq_epoch_if.capture       epoch,
    aq_snap_rd_if.server      snap
);

  localparam int SNAP_WORDS = snapshot_words_of(WIDEBAND);
  localparam int FIFO_ADDR_W = 4;

  // data, start, overflow, partial, generation
  localparam int FIFO_W = AXI_DATA_W + 5;

  // ---------------------------------------------------------------------------
  // Front end (fe_clk)
  // ---------------------------------------------------------------------------
  logic                  fe_enable;
  logic [           1:0] fe_generation;
  logic                  fe_fifo_in_reset;
  logic                  fe_word_valid;
  logic                  fe_word_ready;
  logic [AXI_DATA_W-1:0] fe_word_data;
  logic                  fe_word_start;
  logic                  fe_word_overflow;
  logic                  fe_word_partial;
  logic [           1:0] fe_word_generation;

  logic                  running;
  logic [           1:0] stream_generation;

  // The generation is Gray coded, so a synchronized copy is always a value
  // the clk side has held
  aq_sync #(
      .WIDTH(3)
  ) u_stream_sync (
      .clk  (fe_clk),
      .rst_n(fe_rst_n),
      .d    ({running, stream_generation}),
      .q    ({fe_enable, fe_generation})
  );

  aq_capture_packer #(
      .WIDEBAND(WIDEBAND)
  ) u_packer (
      .fe_clk         (fe_clk),
      .fe_rst_n       (fe_rst_n),
      .fe_valid       (fe_valid),
      .fe_data        (fe_data),
      .enable         (fe_enable),
      .generation     (fe_generation),
      .fifo_in_reset  (fe_fifo_in_reset),
      .word_valid     (fe_word_valid),
      .word_ready     (fe_word_ready),
      .word_data      (fe_word_data),
      .word_start     (fe_word_start),
      .word_overflow  (fe_word_overflow),
      .word_partial   (fe_word_partial),
      .word_generation(fe_word_generation)
  );

  // ---------------------------------------------------------------------------
  // Sample FIFO
  // ---------------------------------------------------------------------------
  logic                  fifo_valid;
  logic                  fifo_ready;
  logic [    FIFO_W-1:0] fifo_data;
  logic [    FIFO_W-1:0] fe_fifo_data;
  logic                  fifo_in_reset;
  logic [AXI_DATA_W-1:0] word_data;
  logic                  word_start;
  logic                  word_overflow;
  logic                  word_partial;
  logic [           1:0] word_generation;

  assign fe_fifo_data = {
    fe_word_generation, fe_word_partial, fe_word_overflow, fe_word_start, fe_word_data
  };

  aq_async_fifo #(
      .WIDTH (FIFO_W),
      .ADDR_W(FIFO_ADDR_W)
  ) u_fifo (
      .wr_clk     (fe_clk),
      .wr_rst_n   (fe_rst_n),
      .wr_valid   (fe_word_valid),
      .wr_ready   (fe_word_ready),
      .wr_data    (fe_fifo_data),
      .wr_in_reset(fe_fifo_in_reset),
      .rd_clk     (clk),
      .rd_rst_n   (rst_n),
      .rd_valid   (fifo_valid),
      .rd_ready   (fifo_ready),
      .rd_data    (fifo_data),
      .rd_in_reset(fifo_in_reset)
  );

  assign {word_generation, word_partial, word_overflow, word_start, word_data} = fifo_data;

  // ---------------------------------------------------------------------------
  // Writer and epochs
  // ---------------------------------------------------------------------------
  logic                   write_valid;
  logic [SNAP_ADDR_W-1:0] write_addr;
  logic [ AXI_DATA_W-1:0] write_data;
  logic                   epoch_valid;
  logic [    EPOCH_W-1:0] newest_epoch;
  logic [    EPOCH_W-1:0] oldest_epoch;
  logic [    EPOCH_W-1:0] current_epoch;
  logic                   gap;
  logic                   done_event;
  logic                   overflow_event;
  logic                   gap_event;
  logic                   overrun_event;

  aq_capture_writer #(
      .WIDEBAND(WIDEBAND)
  ) u_writer (
      .clk              (clk),
      .rst_n            (rst_n),
      .mode             (ctl.mode),
      .one_shot_blocks  (ctl.one_shot_blocks),
      .start            (ctl.start),
      .stop             (ctl.stop),
      .running          (running),
      .stream_generation(stream_generation),
      .fifo_in_reset    (fifo_in_reset),
      .fifo_valid       (fifo_valid),
      .fifo_ready       (fifo_ready),
      .fifo_data        (word_data),
      .fifo_start       (word_start),
      .fifo_overflow    (word_overflow),
      .fifo_partial     (word_partial),
      .fifo_generation  (word_generation),
      .pin_valid        (epoch.pin_valid),
      .pin_epoch        (epoch.pin_epoch),
      .epoch_valid      (epoch_valid),
      .newest_epoch     (newest_epoch),
      .oldest_epoch     (oldest_epoch),
      .epoch            (current_epoch),
      .gap              (gap),
      .done_event       (done_event),
      .overflow_event   (overflow_event),
      .gap_event        (gap_event),
      .overrun_event    (overrun_event),
      .write_valid      (write_valid),
      .write_addr       (write_addr),
      .write_data       (write_data)
  );

  assign ctl.running         = running;
  assign ctl.start_ready     = !fifo_in_reset;
  assign ctl.epoch_valid     = epoch_valid;
  assign ctl.newest_epoch    = newest_epoch;
  assign ctl.oldest_epoch    = oldest_epoch;
  assign ctl.done_event      = done_event;
  assign ctl.overflow_event  = overflow_event;
  assign ctl.gap_event       = gap_event;
  assign ctl.overrun_event   = overrun_event;

  assign epoch.epoch_valid   = epoch_valid;
  assign epoch.newest_epoch  = newest_epoch;
  assign epoch.oldest_epoch  = oldest_epoch;
  assign epoch.current_epoch = current_epoch;
  assign epoch.running       = running;
  assign epoch.gap           = gap;

  // ---------------------------------------------------------------------------
  // Snapshot port
  // ---------------------------------------------------------------------------
  // Writes win the port. A granted read is registered into the RAM in the
  // next clock, and the RAM registers its data twice after the macros, so the
  // data is out SNAP_READ_LATENCY clocks after the grant.
  logic                         read_grant;
  logic                         ram_en;
  logic                         ram_we;
  logic [      SNAP_ADDR_W-1:0] ram_addr;
  logic [       AXI_DATA_W-1:0] ram_wr_data;
  logic [       AXI_DATA_W-1:0] ram_rd_data;
  logic [SNAP_READ_LATENCY-1:0] read_stage;

  assign read_grant = snap.req && !write_valid;
  assign snap.gnt   = read_grant;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ram_en     <= 1'b0;
      ram_we     <= 1'b0;
      read_stage <= '0;
    end else begin
      ram_en     <= write_valid || read_grant;
      ram_we     <= write_valid;
      read_stage <= {read_stage[SNAP_READ_LATENCY-2:0], read_grant};
    end
  end

  always_ff @(posedge clk) begin
    if (write_valid || read_grant) begin
      ram_addr <= write_valid ? write_addr : snap.addr;
    end
    if (write_valid) begin
      ram_wr_data <= write_data;
    end
  end

  aq_ram_sp #(
      .DEPTH       (SNAP_WORDS),
      .WIDTH       (AXI_DATA_W),
      .READ_LATENCY(SNAP_RAM_LATENCY)
  ) u_snapshot (
      .clk    (clk),
      .en     (ram_en),
      .we     (ram_we),
      .addr   (ram_addr),
      .wr_data(ram_wr_data),
      .rd_data(ram_rd_data)
  );

  assign snap.rvalid = read_stage[SNAP_READ_LATENCY-1];
  assign snap.rdata  = ram_rd_data;

endmodule
