// =============================================================================
// aq_seq_slots.sv  Spectrum slot tags and group slot assignment
// =============================================================================

module aq_seq_slots
  import aq_pkg::*;
#(
    parameter  bit WIDEBAND = 1'b0,
    localparam int SLOTS    = slots_of(WIDEBAND),
    localparam int LENGTH_W = $clog2(SLOTS + 1)
) (
    input logic clk,
    input logic rst_n,

    // invalidation
    input logic flush,

    // group setup
    input  logic                            setup_start,
    input  logic [ EPOCH_W-1:0]             setup_epoch,
    input  logic [LENGTH_W-1:0]             setup_length,
    input  logic                            setup_offset,
    input  logic [ PHASE_W-1:0]             setup_centre,
    input  logic                            setup_keep_both,
    output logic                            setup_busy,
    output logic                            setup_done,
    output logic [   SLOTS-1:0][SLOT_W-1:0] group_slot,
    output logic [   SLOTS-1:0]             group_miss,
    output logic [   SLOTS-1:0]             group_covered,

    // tag write, the cycle after a data transform starts
    input logic               write_valid,
    // The wideband build has four slots and leaves the upper slot bits unused.
    // verilator lint_off UNUSEDSIGNAL
    input logic [ SLOT_W-1:0] write_slot,
    // verilator lint_on UNUSEDSIGNAL
    input logic [EPOCH_W-1:0] write_epoch,
    input logic               write_offset,
    input logic [PHASE_W-1:0] write_centre
);

  localparam int INDEX_W = (SLOTS > 1) ? $clog2(SLOTS) : 1;

  typedef enum logic [1:0] {
    SETUP_IDLE,
    SETUP_LOOKUP,
    SETUP_DRAIN,
    SETUP_ASSIGN
  } setup_state_e;

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------
  function automatic logic [INDEX_W-1:0] lowest_set(input logic [SLOTS-1:0] mask);
    lowest_set = '0;
    for (int k = SLOTS - 1; k >= 0; k--) begin
      if (mask[k]) lowest_set = INDEX_W'(k);
    end
  endfunction

  function automatic logic [SLOT_W-1:0] encode(input logic [SLOTS-1:0] onehot);
    encode = '0;
    for (int k = 0; k < SLOTS; k++) begin
      if (onehot[k]) encode = encode | SLOT_W'(k);
    end
  endfunction

  function automatic logic [SLOT_W-1:0] widen(input logic [INDEX_W-1:0] index);
    widen = '0;
    widen[INDEX_W-1:0] = index;
  endfunction

  // ---------------------------------------------------------------------------
  // Tag table
  // ---------------------------------------------------------------------------
  logic [  SLOTS-1:0]              tag_valid;
  logic [  SLOTS-1:0][EPOCH_W-1:0] tag_epoch;
  logic [  SLOTS-1:0]              tag_offset;
  logic [  SLOTS-1:0][PHASE_W-1:0] tag_centre;
  logic [INDEX_W-1:0]              victim_base;
  logic [INDEX_W-1:0]              write_index;

  assign write_index = write_slot[INDEX_W-1:0];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tag_valid   <= '0;
      victim_base <= '0;
    end else begin
      if (flush) tag_valid <= '0;
      if (write_valid) begin
        tag_valid[write_index] <= 1'b1;
        victim_base            <= write_index + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (write_valid) begin
      tag_epoch[write_index]  <= write_epoch;
      tag_offset[write_index] <= write_offset;
      tag_centre[write_index] <= write_centre;
    end
  end

  // ---------------------------------------------------------------------------
  // Setup control
  // ---------------------------------------------------------------------------
  setup_state_e                state;
  logic         [LENGTH_W-1:0] length;
  logic                        offset;
  logic                        keep_both;
  logic         [   SLOTS-1:0] centre_equal;
  logic         [ EPOCH_W-1:0] probe_epoch;
  logic         [ INDEX_W-1:0] probe_index;
  logic                        probe_last;
  logic                        probe_valid;
  logic                        compare_valid;
  logic         [   SLOTS-1:0] assign_pending;
  logic         [   SLOTS-1:0] protect;
  logic         [   SLOTS-1:0] taken;
  logic         [ INDEX_W-1:0] scan_base;

  assign probe_valid = (state == SETUP_LOOKUP);
  assign probe_last  = (LENGTH_W'(probe_index) == length - LENGTH_W'(1));
  assign setup_busy  = (state != SETUP_IDLE);

  // ---------------------------------------------------------------------------
  // Compare stage
  // ---------------------------------------------------------------------------
  logic [  SLOTS-1:0] match;
  logic [INDEX_W-1:0] compare_index;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      compare_valid <= 1'b0;
      match         <= '0;
      compare_index <= '0;
    end else begin
      compare_valid <= probe_valid;
      compare_index <= probe_index;
      for (int k = 0; k < SLOTS; k++) begin
        match[k] <= probe_valid && tag_valid[k] && centre_equal[k] && (tag_epoch[k] == probe_epoch);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Hit stage
  // ---------------------------------------------------------------------------
  logic [SLOTS-1:0] match_this;
  logic [SLOTS-1:0] match_other;
  logic [SLOTS-1:0] match_keep;

  assign match_this  = match & (offset ? tag_offset : ~tag_offset);
  assign match_other = match & (offset ? ~tag_offset : tag_offset);
  assign match_keep  = keep_both ? match : match_this;

  // ---------------------------------------------------------------------------
  // Victim choice
  // ---------------------------------------------------------------------------
  // Misses fill slots round robin from the slot after the last one written,
  // so a job does not evict the spectra that the job before it left behind.
  logic [  SLOTS-1:0] free;
  logic [  SLOTS-1:0] free_upper;
  logic [INDEX_W-1:0] victim;
  logic [INDEX_W-1:0] assign_index;

  always_comb begin
    free = ~(protect | taken);
    for (int k = 0; k < SLOTS; k++) begin
      free_upper[k] = free[k] && (INDEX_W'(k) >= scan_base);
    end
    victim       = (|free_upper) ? lowest_set(free_upper) : lowest_set(free);
    assign_index = lowest_set(assign_pending);
  end

  // ---------------------------------------------------------------------------
  // Setup state machine
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state          <= SETUP_IDLE;
      setup_done     <= 1'b0;
      group_miss     <= '0;
      group_covered  <= '0;
      assign_pending <= '0;
      protect        <= '0;
      taken          <= '0;
      scan_base      <= '0;
      probe_index    <= '0;
      length         <= '0;
      offset         <= 1'b0;
      keep_both      <= 1'b0;
    end else begin
      setup_done <= 1'b0;

      // hit stage results
      if (compare_valid) begin
        group_miss[compare_index]     <= ~|match_this;
        assign_pending[compare_index] <= ~|match_this;
        group_covered[compare_index]  <= (|match_this) && (|match_other);
        protect                       <= protect | match_keep;
      end

      case (state)
        SETUP_IDLE: begin
          if (setup_start) begin
            state          <= SETUP_LOOKUP;
            length         <= setup_length;
            offset         <= setup_offset;
            keep_both      <= setup_keep_both;
            probe_index    <= '0;
            group_miss     <= '0;
            group_covered  <= '0;
            assign_pending <= '0;
            protect        <= '0;
            taken          <= '0;
            scan_base      <= victim_base;
          end
        end

        SETUP_LOOKUP: begin
          probe_index <= probe_index + INDEX_W'(1);
          if (probe_last) state <= SETUP_DRAIN;
        end

        SETUP_DRAIN: begin
          if (!compare_valid) state <= SETUP_ASSIGN;
        end

        SETUP_ASSIGN: begin
          if (assign_pending == '0) begin
            state      <= SETUP_IDLE;
            setup_done <= 1'b1;
          end else begin
            assign_pending[assign_index] <= 1'b0;
            taken[victim]                <= 1'b1;
            scan_base                    <= victim + INDEX_W'(1);
          end
        end

        default: state <= SETUP_IDLE;
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // Group slot numbers
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (compare_valid) group_slot[compare_index] <= encode(match_this);
    if (state == SETUP_ASSIGN && assign_pending != '0) begin
      group_slot[assign_index] <= widen(victim);
    end
  end

  // ---------------------------------------------------------------------------
  // Probe epochs and centre compare
  // ---------------------------------------------------------------------------
  // The centre word is fixed for a whole setup, so its compare is taken once
  // at the start and the lookup stage carries the epoch compare alone.
  always_ff @(posedge clk) begin
    if (setup_start && state == SETUP_IDLE) begin
      probe_epoch <= setup_epoch;
      for (int k = 0; k < SLOTS; k++) centre_equal[k] <= (tag_centre[k] == setup_centre);
    end else if (probe_valid) begin
      probe_epoch <= probe_epoch + 1'b1;
    end
  end

endmodule
