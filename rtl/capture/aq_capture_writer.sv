// =============================================================================
// aq_capture_writer.sv  Snapshot writer, block tracking and capture control
// =============================================================================

module aq_capture_writer
  import aq_pkg::*;
#(
    parameter bit WIDEBAND = 1'b0
) (
    input logic clk,
    input logic rst_n,

    // capture control
    input  capture_mode_e                    mode,
    input  logic          [CAP_BLOCKS_W-1:0] one_shot_blocks,
    input  logic                             start,
    input  logic                             stop,
    output logic                             running,

    // stream control towards the front end
    output logic [1:0] stream_generation,

    // words from the sample FIFO
    input  logic                  fifo_in_reset,
    input  logic                  fifo_valid,
    output logic                  fifo_ready,
    input  logic [AXI_DATA_W-1:0] fifo_data,
    input  logic                  fifo_start,
    input  logic                  fifo_overflow,
    input  logic                  fifo_partial,
    input  logic [           1:0] fifo_generation,

    // pin from the sequencer
    input logic               pin_valid,
    input logic [EPOCH_W-1:0] pin_epoch,

    // residency window
    output logic               epoch_valid,
    output logic [EPOCH_W-1:0] newest_epoch,
    output logic [EPOCH_W-1:0] oldest_epoch,
    output logic [EPOCH_W-1:0] epoch,
    output logic               gap,

    // events, at most one per clock
    output logic done_event,
    output logic overflow_event,
    output logic gap_event,
    output logic overrun_event,

    // snapshot write, taken in the clock it is presented
    output logic                   write_valid,
    output logic [SNAP_ADDR_W-1:0] write_addr,
    output logic [ AXI_DATA_W-1:0] write_data
);

  // ---------------------------------------------------------------------------
  // Build figures
  // ---------------------------------------------------------------------------
  localparam int POINTS = points_of(n1_of(WIDEBAND), R5_DIGITS_FULL);
  localparam int SAMPLES_PER_WORD = samples_per_word_of(WIDEBAND);
  localparam int SAMPLE_BITS = sample_bits_of(WIDEBAND);
  localparam int RING_BLOCKS = ring_blocks_of(WIDEBAND);
  localparam int SNAP_WORDS = snapshot_words_of(WIDEBAND);
  localparam int RING_SLOT_W = $clog2(RING_BLOCKS);

  localparam int ALIGN = align_blocks_of(WIDEBAND);
  localparam int ALIGN_W = $clog2(ALIGN);
  localparam int GROUP_WORDS = ALIGN * POINTS / SAMPLES_PER_WORD;

  // Words owned by block b of an aligned group of four (a word belongs to the
  // block of its first sample)
  function automatic int block_words(input int block);
    int first;
    int next;
    first = (block * POINTS + SAMPLES_PER_WORD - 1) / SAMPLES_PER_WORD;
    next  = ((block + 1) * POINTS + SAMPLES_PER_WORD - 1) / SAMPLES_PER_WORD;
    return next - first;
  endfunction

  // Bit offset of the stream's word grid against the ring's, by start quarter
  function automatic int grid_bits(input int part);
    return ((part * POINTS) % SAMPLES_PER_WORD) * SAMPLE_BITS;
  endfunction

  localparam int WORDS_LEFT_W = $clog2(block_words(0) + 1);
  localparam logic [1:0] QUARTER_MASK = 2'(ALIGN - 1);
  localparam logic [EPOCH_W-1:0] PIN_REACH = RING_BLOCKS - 2;
  localparam logic [SNAP_ADDR_W-1:0] LAST_WORD = SNAP_ADDR_W'(SNAP_WORDS - 1);
  localparam int RESIDENT_W = $clog2(RING_BLOCKS);
  localparam logic [RESIDENT_W-1:0] RESIDENT_MAX = RESIDENT_W'(RING_BLOCKS - 1);

  if (ALIGN > 4) begin : gen_align_check
    $error("aq_capture_writer: aligned groups longer than four blocks");
  end

  if (RING_BLOCKS - 1 >= 2 ** CAP_BLOCKS_W) begin : gen_one_shot_check
    $error("aq_capture_writer: one-shot length too narrow for D - 1 blocks");
  end

  function automatic logic [WORDS_LEFT_W-1:0] quarter_words(input logic [1:0] part);
    case (part)
      2'd0: return WORDS_LEFT_W'(block_words(0));
      2'd1: return WORDS_LEFT_W'(block_words(1));
      2'd2: return WORDS_LEFT_W'(block_words(2));
      default: return WORDS_LEFT_W'(block_words(3));
    endcase
  endfunction

  function automatic logic [AXI_DATA_W-1:0] regrid(input logic [1:0] part,
                                                   input logic [AXI_DATA_W-1:0] word,
                                                   input logic [AXI_DATA_W-1:0] previous);
    case (part)
      2'd1:
      if (grid_bits(1) != 0)
        return (word << grid_bits(1)) | (previous >> (AXI_DATA_W - grid_bits(1)));
      2'd2:
      if (grid_bits(2) != 0)
        return (word << grid_bits(2)) | (previous >> (AXI_DATA_W - grid_bits(2)));
      2'd3:
      if (grid_bits(3) != 0)
        return (word << grid_bits(3)) | (previous >> (AXI_DATA_W - grid_bits(3)));
      default: ;
    endcase
    return word;
  endfunction

  // ---------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------
  logic                    one_shot;
  logic [CAP_BLOCKS_W-1:0] blocks_target;
  logic [CAP_BLOCKS_W-1:0] blocks_done;

  logic                    held_valid;
  logic [  AXI_DATA_W-1:0] held_data;
  logic                    held_start;
  logic                    held_overflow;
  logic                    held_partial;
  logic [             1:0] held_generation;

  logic                    live;
  logic                    writing;
  logic                    paused;
  logic [             1:0] quarter;
  logic [             1:0] grid_quarter;
  logic [WORDS_LEFT_W-1:0] words_left;
  logic                    block_first;
  logic [  AXI_DATA_W-1:0] previous_word;
  logic                    tail_pending;
  logic [             1:0] repeats;
  logic                    rewrite;

  logic [     EPOCH_W-1:0] epoch_reach;
  logic                    pin_allows;
  logic [ SNAP_ADDR_W-1:0] write_ptr;
  logic [ SNAP_ADDR_W-1:0] write_ptr_next;
  logic [ SNAP_ADDR_W-1:0] restart_ptr;
  logic [ SNAP_ADDR_W-1:0] restart_ptr_next;
  logic [  RESIDENT_W-1:0] resident;

  logic                    fifo_in_reset_seen;
  logic                    reset_pending;
  logic [             3:0] events_pending;

  // ---------------------------------------------------------------------------
  // Word decisions
  // ---------------------------------------------------------------------------
  logic                    stop_now;
  logic                    start_now;
  logic                    control_now;
  logic                    accepted;
  logic                    stream_start;
  logic                    repeat_word;
  logic                    tail_now;
  logic                    tail_next;
  logic                    rewrite_now;
  logic                    skip_now;
  logic                    advance_now;
  logic                    overflow_restart;
  logic [             1:0] start_quarter;
  logic                    in_block;
  logic                    first_now;
  logic [WORDS_LEFT_W-1:0] words_left_now;
  logic [             1:0] quarter_now;
  logic                    writing_now;
  logic                    paused_now;
  logic                    end_word;
  logic                    aligned;
  logic                    write_now;
  logic                    begin_now;
  logic                    pause_now;
  logic                    resume_restart;
  logic                    complete_now;
  logic [ SNAP_ADDR_W-1:0] write_target;
  logic                    one_shot_finished;
  logic                    reset_now;
  logic                    window_clear;
  logic [             3:0] events_raw;

  assign stop_now = stop || (start && mode == CAP_STOP);
  assign start_now = start && !stop_now;
  assign control_now = stop_now || start_now;

  assign accepted = held_valid && running && !control_now && (held_generation == stream_generation);
  assign stream_start = accepted && held_start;
  assign start_quarter = epoch[1:0] & QUARTER_MASK;
  assign overflow_restart = stream_start && live;

  // A narrowband block can end inside a stream word. The packer then sends
  // the word cut at the block end, and the same word again once it is full.
  // Where the block's last snapshot word takes its samples from the high part
  // of a stream word, the writer adds a word of its own, the tail, in the
  // clock after that stream word. The words that follow the block end and
  // carry no new snapshot word are repeats, and only the last of them is
  // written, over the block's last word, with the next block's first samples.
  assign repeat_word = accepted && !held_start && live && (repeats != '0);
  assign tail_now = tail_pending && live && !control_now;

  // A stream that opens on an aligned block starts with that block's first
  // word. Otherwise its first word still belongs to the block before, which
  // the stream does not hold, and is only used to fill the regrid register.
  assign in_block = (accepted && !held_start && live && repeats == '0) ||
      (stream_start && start_quarter == 2'd0) || tail_now;

  assign first_now = stream_start || block_first;
  assign words_left_now = stream_start ? quarter_words(2'd0) : words_left;
  assign quarter_now = stream_start ? 2'd0 : quarter;
  assign writing_now = !stream_start && writing;
  assign paused_now = !stream_start && paused;
  assign end_word = (words_left_now == WORDS_LEFT_W'(1));
  assign aligned = ((epoch[1:0] & QUARTER_MASK) == 2'd0);

  assign tail_next = in_block && !tail_now && (quarter_now < grid_quarter) &&
      (words_left_now == WORDS_LEFT_W'(2));
  assign rewrite_now = repeat_word && rewrite && (repeats == 2'd1);
  assign skip_now = repeat_word && rewrite && (repeats == 2'd2);

  always_comb begin
    write_now      = 1'b0;
    begin_now      = 1'b0;
    pause_now      = 1'b0;
    resume_restart = 1'b0;
    if (in_block) begin
      if (writing_now) begin
        write_now = pin_allows;
        pause_now = !pin_allows;
      end else if (first_now && aligned) begin
        begin_now      = pin_allows;
        write_now      = pin_allows;
        resume_restart = pin_allows && paused_now;
        pause_now      = !pin_allows && !paused_now;
      end
    end
  end

  assign complete_now = write_now && end_word;
  assign advance_now = (write_now && !held_partial && !tail_now) || rewrite_now || skip_now;
  assign write_target = begin_now ? restart_ptr : (tail_now ? write_ptr_next : write_ptr);
  assign one_shot_finished = complete_now && one_shot && (blocks_done + 1'b1 == blocks_target);

  // A front-end reset is taken in a clock without a word, so that its event
  // never meets one raised by a word
  assign reset_now = reset_pending && !held_valid && !tail_pending && !control_now && running;

  assign window_clear = start_now || reset_now || overflow_restart || resume_restart;

  // done, overflow, gap, overrun
  assign events_raw = {
    pause_now,
    reset_now || overflow_restart,
    stream_start && held_overflow,
    one_shot_finished || (start_now && mode == CAP_ONE_SHOT && one_shot_blocks == '0)
  };

  assign fifo_ready = !held_valid && !tail_pending;

  // ---------------------------------------------------------------------------
  // Word holding register
  // ---------------------------------------------------------------------------
  // Words are taken every second clock at most, and not in a tail clock, so
  // that the epoch, the pin compare and the restart pointer have settled
  // before the next decision.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held_valid <= 1'b0;
    end else begin
      held_valid <= fifo_valid && fifo_ready;
    end
  end

  always_ff @(posedge clk) begin
    if (fifo_valid && fifo_ready) begin
      held_data       <= fifo_data;
      held_start      <= fifo_start;
      held_overflow   <= fifo_overflow;
      held_partial    <= fifo_partial;
      held_generation <= fifo_generation;
    end
  end

  // ---------------------------------------------------------------------------
  // Capture control and stream tracking
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      running           <= 1'b0;
      one_shot          <= 1'b0;
      blocks_target     <= '0;
      blocks_done       <= '0;
      stream_generation <= '0;
      live              <= 1'b0;
      writing           <= 1'b0;
      paused            <= 1'b0;
      quarter           <= '0;
      grid_quarter      <= '0;
      words_left        <= '0;
      block_first       <= 1'b0;
      tail_pending      <= 1'b0;
      repeats           <= '0;
      rewrite           <= 1'b0;
      epoch             <= '0;
      epoch_reach       <= '0 - PIN_REACH;
      write_ptr         <= '0;
    end else begin
      tail_pending <= 1'b0;

      if (stop_now) begin
        running <= 1'b0;
        live    <= 1'b0;
        writing <= 1'b0;
        paused  <= 1'b0;
        repeats <= '0;
      end else if (start_now) begin
        running           <= !(mode == CAP_ONE_SHOT && one_shot_blocks == '0);
        one_shot          <= (mode == CAP_ONE_SHOT);
        blocks_target     <= one_shot_blocks;
        stream_generation <= {stream_generation[0], !stream_generation[1]};
        live              <= 1'b0;
        writing           <= 1'b0;
        paused            <= 1'b0;
        repeats           <= '0;
      end else if (reset_now) begin
        live    <= 1'b0;
        writing <= 1'b0;
        paused  <= 1'b0;
        repeats <= '0;
      end else begin
        if (stream_start) begin
          live         <= 1'b1;
          grid_quarter <= start_quarter;
          quarter      <= start_quarter;
          words_left   <= quarter_words(start_quarter);
          block_first  <= 1'b1;
          writing      <= 1'b0;
          paused       <= 1'b0;
          repeats      <= '0;
        end

        if (repeat_word) begin
          repeats <= repeats - 1'b1;
        end

        if (in_block) begin
          if (end_word) begin
            quarter     <= quarter_now + 1'b1;
            words_left  <= quarter_words(quarter_now + 1'b1);
            block_first <= 1'b1;
            epoch       <= epoch + 1'b1;
            epoch_reach <= epoch_reach + 1'b1;
            repeats     <= {tail_now && held_partial, tail_now ^ held_partial};
            rewrite     <= write_now;
          end else begin
            words_left  <= words_left_now - 1'b1;
            block_first <= 1'b0;
          end
        end

        tail_pending <= tail_next;

        if (advance_now) begin
          write_ptr <= begin_now ? restart_ptr_next : write_ptr_next;
        end

        if (begin_now) begin
          writing     <= 1'b1;
          paused      <= 1'b0;
          blocks_done <= '0;
        end

        if (pause_now) begin
          writing <= 1'b0;
          paused  <= 1'b1;
        end

        if (complete_now) begin
          blocks_done <= blocks_done + 1'b1;
        end

        if (one_shot_finished) begin
          running <= 1'b0;
          live    <= 1'b0;
          writing <= 1'b0;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Regrid and write request
  // ---------------------------------------------------------------------------
  // A cut word leaves the regrid register to the full word that follows it
  always_ff @(posedge clk) begin
    if (accepted && !held_partial) begin
      previous_word <= held_data;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_valid <= 1'b0;
    end else begin
      write_valid <= write_now || rewrite_now;
    end
  end

  always_ff @(posedge clk) begin
    if (write_now || rewrite_now) begin
      write_addr <= write_target;
      if (tail_now) begin
        write_data <= regrid(grid_quarter, '0, held_data);
      end else begin
        write_data <= regrid(stream_start ? 2'd0 : grid_quarter, held_data, previous_word);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Pin compare and pointers
  // ---------------------------------------------------------------------------
  // These settle in the clock between two words, so the word decision sees
  // only flops.
  // Block e may be written only while the oldest pinned epoch is at least
  // e - (D - 2), so completing e keeps the pinned block in the window.
  logic [EPOCH_W-1:0] pin_margin;
  logic [RING_SLOT_W-1:0] slot;

  assign pin_margin = pin_epoch - epoch_reach;
  assign slot       = epoch[RING_SLOT_W-1:0];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pin_allows       <= 1'b1;
      restart_ptr      <= '0;
      restart_ptr_next <= '0;
      write_ptr_next   <= '0;
    end else begin
      pin_allows       <= !pin_valid || !pin_margin[EPOCH_W-1];
      restart_ptr      <= SNAP_ADDR_W'(slot >> ALIGN_W) * SNAP_ADDR_W'(GROUP_WORDS);
      restart_ptr_next <= SNAP_ADDR_W'(slot >> ALIGN_W) * SNAP_ADDR_W'(GROUP_WORDS) + 1'b1;
      write_ptr_next   <= (write_ptr == LAST_WORD) ? '0 : write_ptr + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Residency window
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      epoch_valid  <= 1'b0;
      newest_epoch <= '0;
      oldest_epoch <= '0;
      resident     <= '0;
      gap          <= 1'b0;
    end else begin
      gap <= window_clear;
      if (window_clear) begin
        epoch_valid <= 1'b0;
        resident    <= '0;
      end
      if (complete_now) begin
        epoch_valid  <= 1'b1;
        newest_epoch <= epoch;
        if (!epoch_valid) begin
          oldest_epoch <= epoch;
          resident     <= RESIDENT_W'(1);
        end else if (resident == RESIDENT_MAX) begin
          oldest_epoch <= oldest_epoch + 1'b1;
        end else begin
          resident <= resident + 1'b1;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Front-end reset detection
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fifo_in_reset_seen <= 1'b1;
      reset_pending      <= 1'b0;
    end else begin
      fifo_in_reset_seen <= fifo_in_reset;
      if (fifo_in_reset && !fifo_in_reset_seen) begin
        reset_pending <= 1'b1;
      end else if (reset_now || !running || start_now) begin
        reset_pending <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Events
  // ---------------------------------------------------------------------------
  // Raw events wait in a pending bit and leave one per clock, lowest bit
  // first. An overflow restart raises overflow and gap in the same clock.
  logic [3:0] events_all;
  logic [3:0] events_out;

  assign events_all = events_pending | events_raw;
  assign events_out = events_all & (~events_all + 1'b1);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      events_pending <= '0;
      done_event     <= 1'b0;
      overflow_event <= 1'b0;
      gap_event      <= 1'b0;
      overrun_event  <= 1'b0;
    end else begin
      events_pending <= events_all & ~events_out;
      done_event     <= events_out[0];
      overflow_event <= events_out[1];
      gap_event      <= events_out[2];
      overrun_event  <= events_out[3];
    end
  end

endmodule
