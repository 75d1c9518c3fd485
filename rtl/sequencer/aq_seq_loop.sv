// =============================================================================
// aq_seq_loop.sv  Search loop counters and transform issue
// =============================================================================

module aq_seq_loop
  import aq_pkg::*;
#(
    parameter  bit WIDEBAND = 1'b0,
    localparam int SLOTS    = slots_of(WIDEBAND),
    localparam int LENGTH_W = $clog2(SLOTS + 1)
) (
    input logic clk,
    input logic rst_n,

    // job
    input  logic                go,
    input  logic                halt,
    input  logic [BLOCKS_W-1:0] blocks,
    input  logic [ EPOCH_W-1:0] start_epoch,
    input  logic [ PHASE_W-1:0] centre_freq,
    input  logic                chip_buffer,
    output logic                finished,
    output logic                saturated,
    output logic                final_started,
    output logic                final_firing,
    output logic                chip_release,

    // slot setup and tag write
    output logic                            setup_start,
    output logic [ EPOCH_W-1:0]             setup_epoch,
    output logic [LENGTH_W-1:0]             setup_length,
    output logic                            setup_offset,
    output logic [ PHASE_W-1:0]             setup_centre,
    output logic                            setup_keep_both,
    input  logic                            setup_busy,
    input  logic                            setup_done,
    input  logic [   SLOTS-1:0][SLOT_W-1:0] group_slot,
    input  logic [   SLOTS-1:0]             group_miss,
    output logic                            write_valid,
    output logic [  SLOT_W-1:0]             write_slot,
    output logic [ EPOCH_W-1:0]             write_epoch,
    output logic                            write_offset,
    output logic [ PHASE_W-1:0]             write_centre,

    // transform
    input  logic                      xf_ready,
    output logic                      xf_start,
    output logic signed [SHIFT_W-1:0] xf_in_shift,
    output logic signed [  EXP_W-1:0] xf_in_exp,
    input  logic                      xf_done,
    input  logic                      xf_done_sat,

    // replica
    output logic                      replica_start,
    output xform_kind_e               replica_kind,
    output logic        [EPOCH_W-1:0] replica_epoch,
    output logic                      replica_offset,
    output logic        [PHASE_W-1:0] replica_centre,
    output logic                      replica_chip_buffer,
    input  logic                      replica_ready,
    input  logic signed [SHIFT_W-1:0] replica_src_shift,
    input  logic signed [  EXP_W-1:0] replica_src_exp,

    // spectrum store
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

    // detect context
    output logic                  context_valid,
    output logic [    CELL_W-1:0] doppler_cell,
    output logic [ACC_SLOT_W-1:0] acc_slot,
    output logic                  first_block,
    output logic                  last_block,
    input  logic                  detect_ready,

    // lane source select
    output xform_kind_e source_kind
);

  localparam int CELLS_PER_SET = acc_cells_of(WIDEBAND);
  localparam int BIN_CELLS = CELLS / 2;
  localparam int SETS = BIN_CELLS / CELLS_PER_SET;
  localparam int SET_W = (SETS > 1) ? $clog2(SETS) : 1;
  localparam int BIN_W = $clog2(BIN_CELLS);
  localparam int INDEX_W = (SLOTS > 1) ? $clog2(SLOTS) : 1;
  localparam int BIN_CENTRE = BIN_CELLS / 2;
  localparam logic [EPOCH_W-1:0] SLOT_STEP = SLOTS;

  typedef enum logic [2:0] {
    LOOP_IDLE,
    LOOP_CODE,
    LOOP_SETUP,
    LOOP_SETUP_WAIT,
    LOOP_DATA_PICK,
    LOOP_DATA_SUM,
    LOOP_DATA_EMIT,
    LOOP_CORR
  } loop_state_e;

  function automatic logic [INDEX_W-1:0] lowest_set(input logic [SLOTS-1:0] mask);
    lowest_set = '0;
    for (int k = SLOTS - 1; k >= 0; k--) begin
      if (mask[k]) lowest_set = INDEX_W'(k);
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Loop counters
  // ---------------------------------------------------------------------------
  loop_state_e                  state;
  logic                         ending;
  logic                         offset;
  logic        [     SET_W-1:0] set_index;
  logic        [     BIN_W-1:0] bin_base;
  logic        [  BLOCKS_W-1:0] group_base;
  logic        [   EPOCH_W-1:0] group_epoch;
  logic        [  BLOCKS_W-1:0] remaining;
  logic        [ACC_SLOT_W-1:0] cell_in_set;
  logic        [   INDEX_W-1:0] block_in_group;
  logic        [     SLOTS-1:0] pending_miss;
  logic        [   INDEX_W-1:0] pick_index;
  logic                         keep_both;

  logic                         last_group;
  logic        [  LENGTH_W-1:0] group_length;
  logic                         last_block_in_group;
  logic                         last_cell_in_set;
  logic                         last_set;
  logic        [     BIN_W-1:0] bin_index;

  assign last_group          = (remaining <= BLOCKS_W'(SLOTS));
  assign group_length        = last_group ? LENGTH_W'(remaining) : LENGTH_W'(SLOTS);
  assign last_block_in_group = (LENGTH_W'(block_in_group) == group_length - LENGTH_W'(1));
  assign last_cell_in_set    = (cell_in_set == ACC_SLOT_W'(CELLS_PER_SET - 1));
  assign last_set            = (set_index == SET_W'(SETS - 1));
  assign bin_index           = bin_base + BIN_W'(cell_in_set);

  // ---------------------------------------------------------------------------
  // Next transform
  // ---------------------------------------------------------------------------
  logic                          next_valid;
  xform_kind_e                   next_kind;
  logic        [     SLOT_W-1:0] next_slot;
  logic        [    EPOCH_W-1:0] next_epoch;
  logic                          next_offset;
  logic signed [BIN_SHIFT_W-1:0] next_shift;
  logic        [     CELL_W-1:0] next_cell;
  logic        [ ACC_SLOT_W-1:0] next_acc_slot;
  logic                          next_first;
  logic                          next_last;
  logic                          next_final;
  logic                          emit;

  // ---------------------------------------------------------------------------
  // Issue
  // ---------------------------------------------------------------------------
  // The next command is loaded into the output fields once the running
  // transform is done, and the start pulses then wait for every ready in the
  // same cycle, because the detect and store readies may fall on their own.
  logic                          in_flight;
  xform_kind_e                   flight_kind;
  logic                          armed;
  logic                          armed_final;
  logic                          arm;
  logic                          source_ready;
  logic                          fire;
  logic                          tag_pending;

  assign arm = next_valid && !armed && !halt && (!in_flight || xf_done);
  assign source_ready = (source_kind == XF_CORR) ? (store_ready && detect_ready) :
      (replica_ready && store_ready);
  assign fire = armed && !halt && xf_ready && source_ready;
  assign final_firing = fire && armed_final;

  // ---------------------------------------------------------------------------
  // Loop state machine
  // ---------------------------------------------------------------------------
  // A setup looks up the tags, so it waits until the data transform of the
  // group before has started and written its tag.
  assign tag_pending = (armed && source_kind == XF_DATA) || write_valid;
  assign setup_start = (state == LOOP_SETUP) && !setup_busy && !halt && !tag_pending;
  assign setup_epoch = group_epoch;
  assign setup_length = group_length;
  assign setup_offset = offset;
  assign setup_centre = centre_freq;
  assign setup_keep_both = keep_both;

  assign emit = !next_valid && !halt && (state == LOOP_CODE || state == LOOP_DATA_EMIT ||
                                         state == LOOP_CORR);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state          <= LOOP_IDLE;
      ending         <= 1'b0;
      finished       <= 1'b0;
      offset         <= 1'b0;
      set_index      <= '0;
      bin_base       <= '0;
      group_base     <= '0;
      group_epoch    <= '0;
      remaining      <= '0;
      cell_in_set    <= '0;
      block_in_group <= '0;
      pending_miss   <= '0;
      pick_index     <= '0;
      keep_both      <= 1'b0;
    end else begin
      finished <= 1'b0;

      case (state)
        LOOP_IDLE: begin
          if (go) begin
            state     <= LOOP_CODE;
            ending    <= 1'b0;
            keep_both <= (blocks <= BLOCKS_W'(SLOTS / 2));
          end
        end

        LOOP_CODE: begin
          if (emit) begin
            state          <= LOOP_SETUP;
            offset         <= 1'b0;
            set_index      <= '0;
            bin_base       <= '0;
            group_base     <= '0;
            group_epoch    <= start_epoch;
            remaining      <= blocks;
            cell_in_set    <= '0;
            block_in_group <= '0;
          end
        end

        LOOP_SETUP: begin
          if (setup_start) state <= LOOP_SETUP_WAIT;
        end

        LOOP_SETUP_WAIT: begin
          if (setup_done) begin
            state        <= LOOP_DATA_PICK;
            pending_miss <= group_miss;
          end
        end

        LOOP_DATA_PICK: begin
          pick_index <= lowest_set(pending_miss);
          state      <= (pending_miss == '0) ? LOOP_CORR : LOOP_DATA_SUM;
        end

        LOOP_DATA_SUM: state <= LOOP_DATA_EMIT;

        LOOP_DATA_EMIT: begin
          if (emit) begin
            pending_miss[pick_index] <= 1'b0;
            state                    <= LOOP_DATA_PICK;
          end
        end

        LOOP_CORR: begin
          if (emit) begin
            if (!last_block_in_group) begin
              block_in_group <= block_in_group + INDEX_W'(1);
            end else begin
              block_in_group <= '0;
              if (!last_cell_in_set) begin
                cell_in_set <= cell_in_set + ACC_SLOT_W'(1);
              end else begin
                cell_in_set <= '0;
                state       <= LOOP_SETUP;
                if (!last_group) begin
                  group_base  <= group_base + BLOCKS_W'(SLOTS);
                  group_epoch <= group_epoch + SLOT_STEP;
                  remaining   <= remaining - BLOCKS_W'(SLOTS);
                end else begin
                  group_base  <= '0;
                  group_epoch <= start_epoch;
                  remaining   <= blocks;
                  if (!last_set) begin
                    set_index <= set_index + SET_W'(1);
                    bin_base  <= bin_base + BIN_W'(CELLS_PER_SET);
                  end else begin
                    set_index <= '0;
                    bin_base  <= '0;
                    offset    <= 1'b1;
                    if (offset) begin
                      state  <= LOOP_IDLE;
                      ending <= 1'b1;
                    end
                  end
                end
              end
            end
          end
        end

        default: state <= LOOP_IDLE;
      endcase

      // wind down after the last command or on halt
      if ((ending || (halt && state != LOOP_IDLE)) && !next_valid && !armed && !in_flight) begin
        ending   <= 1'b0;
        finished <= 1'b1;
        state    <= LOOP_IDLE;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Command build
  // ---------------------------------------------------------------------------
  logic [EPOCH_W-1:0] data_epoch;
  logic [ SLOT_W-1:0] data_slot;

  always_ff @(posedge clk) begin
    if (state == LOOP_DATA_SUM) begin
      data_epoch <= group_epoch + EPOCH_W'(pick_index);
      data_slot  <= group_slot[pick_index];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      next_valid <= 1'b0;
    end else if (halt) begin
      next_valid <= 1'b0;
    end else if (emit) begin
      next_valid <= 1'b1;
    end else if (arm) begin
      next_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      next_kind     <= XF_CODE;
      next_slot     <= '0;
      next_epoch    <= '0;
      next_offset   <= 1'b0;
      next_shift    <= '0;
      next_cell     <= '0;
      next_acc_slot <= '0;
      next_first    <= 1'b0;
      next_last     <= 1'b0;
      next_final    <= 1'b0;
    end else if (emit) begin
      next_offset <= offset;
      next_final  <= 1'b0;
      case (state)
        LOOP_CODE: next_kind <= XF_CODE;
        LOOP_DATA_EMIT: begin
          next_kind  <= XF_DATA;
          next_slot  <= data_slot;
          next_epoch <= data_epoch;
        end
        default: begin
          next_kind <= XF_CORR;
          next_slot <= group_slot[block_in_group];
          next_shift <= BIN_SHIFT_W'($signed({1'b0, bin_index}) - (BIN_W + 1)'(BIN_CENTRE));
          next_cell <= {bin_index, offset};
          next_acc_slot <= cell_in_set;
          next_first <= (group_base == '0) && (block_in_group == '0);
          next_last <= last_group && last_block_in_group;
          next_final <= last_group && last_block_in_group && last_cell_in_set && last_set && offset;
        end
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // Start outputs
  // ---------------------------------------------------------------------------
  assign xf_start         = fire;
  assign replica_start    = fire && (source_kind != XF_CORR);
  assign store_arm        = fire && (source_kind != XF_CORR);
  assign store_read_start = fire && (source_kind == XF_CORR);
  assign context_valid    = fire && (source_kind == XF_CORR);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      armed               <= 1'b0;
      armed_final         <= 1'b0;
      source_kind         <= XF_CODE;
      replica_kind        <= XF_CODE;
      replica_epoch       <= '0;
      replica_offset      <= 1'b0;
      replica_centre      <= '0;
      replica_chip_buffer <= 1'b0;
      store_arm_code      <= 1'b0;
      store_arm_slot      <= '0;
      store_read_slot     <= '0;
      store_read_shift    <= '0;
      doppler_cell        <= '0;
      acc_slot            <= '0;
      first_block         <= 1'b0;
      last_block          <= 1'b0;
    end else begin
      if (halt || fire) armed <= 1'b0;
      else if (arm) armed <= 1'b1;

      if (arm) begin
        source_kind <= next_kind;
        armed_final <= next_final;
        if (next_kind == XF_CORR) begin
          store_read_slot  <= next_slot;
          store_read_shift <= next_shift;
          doppler_cell     <= next_cell;
          acc_slot         <= next_acc_slot;
          first_block      <= next_first;
          last_block       <= next_last;
        end else begin
          replica_kind        <= next_kind;
          replica_epoch       <= next_epoch;
          replica_offset      <= next_offset;
          replica_centre      <= centre_freq;
          replica_chip_buffer <= chip_buffer;
          store_arm_code      <= (next_kind == XF_CODE);
          store_arm_slot      <= next_slot;
        end
      end
    end
  end

  assign write_slot   = store_arm_slot;
  assign write_epoch  = replica_epoch;
  assign write_offset = replica_offset;
  assign write_centre = replica_centre;

  // Source scaling is combinational from the command fields set with the
  // start, so it is valid in the start cycle.
  assign xf_in_shift  = (source_kind == XF_CORR) ? store_src_shift : replica_src_shift;
  assign xf_in_exp    = (source_kind == XF_CORR) ? store_src_exp : replica_src_exp;

  // ---------------------------------------------------------------------------
  // Completion, saturation and chip release
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_flight     <= 1'b0;
      flight_kind   <= XF_CODE;
      write_valid   <= 1'b0;
      final_started <= 1'b0;
      saturated     <= 1'b0;
      chip_release  <= 1'b0;
    end else begin
      if (fire) begin
        in_flight   <= 1'b1;
        flight_kind <= source_kind;
      end else if (xf_done) begin
        in_flight <= 1'b0;
      end

      if (finished) begin
        final_started <= 1'b0;
      end else if (fire && armed_final) begin
        final_started <= 1'b1;
      end

      if (go) begin
        saturated <= 1'b0;
      end else if ((xf_done && in_flight && xf_done_sat) ||
                   (store_read_start && store_read_sat)) begin
        saturated <= 1'b1;
      end

      chip_release <= xf_done && in_flight && (flight_kind == XF_CODE);

      // The tag is written the cycle after the start to keep the tag table
      // enables off the start path. The fields hold until the next arm.
      write_valid  <= fire && (source_kind == XF_DATA);
    end
  end

endmodule
