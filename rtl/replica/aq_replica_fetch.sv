// =============================================================================
// aq_replica_fetch.sv  Lane word prefetch from snapshot and chip buffer
// =============================================================================

module aq_replica_fetch
  import aq_pkg::*;
#(
    parameter bit WIDEBAND     = 1'b0,
    parameter int COUNT_W      = 12,
    parameter int DEPTH        = 4,
    parameter int SNAP_LATENCY = SNAP_READ_LATENCY
) (
    input logic clk,
    input logic rst_n,

    // command
    input logic                              init,
    input logic                              code_mode,
    input logic                              chip_buffer,
    input logic [LANES-1:0][SNAP_ADDR_W-1:0] start_word,
    input logic [LANES-1:0][    COUNT_W-1:0] word_count,

    // lane heads
    input  logic [LANES-1:0]                 pop,
    output logic [LANES-1:0]                 head_valid,
    output logic [LANES-1:0][AXI_DATA_W-1:0] head_word,

    aq_snap_rd_if.reader snap,
    aq_chip_wr_if.store  chip_wr
);

  localparam int CHIP_WORDS = chip_words_of(WIDEBAND);
  localparam int CHIP_RAM_DEPTH = 2 * CHIP_WORDS;
  localparam int CHIP_RAM_W = $clog2(CHIP_RAM_DEPTH);
  localparam int RESERVED_W = $clog2(DEPTH + 1);
  localparam int LANE_W = $clog2(LANES);
  localparam logic [SNAP_ADDR_W-1:0] LAST_CHIP_WORD = SNAP_ADDR_W'(CHIP_WORDS - 1);

  // ---------------------------------------------------------------------------
  // Chip buffer
  // ---------------------------------------------------------------------------
  logic                  chip_write_valid;
  logic [CHIP_RAM_W-1:0] chip_write_addr;
  logic [AXI_DATA_W-1:0] chip_write_data;
  logic                  chip_read_en;
  logic [CHIP_RAM_W-1:0] chip_read_addr;
  logic [AXI_DATA_W-1:0] chip_read_data;
  logic [AXI_DATA_W-1:0] chip_read_held;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      chip_write_valid <= 1'b0;
    end else begin
      chip_write_valid <= chip_wr.valid;
    end
  end

  always_ff @(posedge clk) begin
    if (chip_wr.valid) begin
      chip_write_addr <= (chip_wr.buffer ? CHIP_RAM_W'(CHIP_WORDS) : '0) +
          CHIP_RAM_W'(chip_wr.addr);
      chip_write_data <= chip_wr.data;
    end
  end

  aq_ram_1r1w #(
      .DEPTH(CHIP_RAM_DEPTH),
      .WIDTH(AXI_DATA_W)
  ) u_chips (
      .clk    (clk),
      .wr_en  (chip_write_valid),
      .wr_addr(chip_write_addr),
      .wr_data(chip_write_data),
      .rd_en  (chip_read_en),
      .rd_addr(chip_read_addr),
      .rd_data(chip_read_data)
  );

  always_ff @(posedge clk) begin
    chip_read_held <= chip_read_data;
  end

  // ---------------------------------------------------------------------------
  // Lane pointers and credits
  // ---------------------------------------------------------------------------
  // A lane reserves a FIFO slot when its read is chosen and frees it when the
  // word is popped, so a returning word always finds room whatever the read
  // latency.
  logic                                    code_words;
  logic                                    chip_high;
  logic [      LANES-1:0][SNAP_ADDR_W-1:0] pointer;
  logic [      LANES-1:0][    COUNT_W-1:0] left;
  logic [      LANES-1:0][ RESERVED_W-1:0] reserved;
  logic [      LANES-1:0]                  need;
  logic [      LANES-1:0]                  chosen;
  logic [     LANE_W-1:0]                  pick;
  logic [     LANE_W-1:0]                  last_pick;
  logic                                    choose;

  logic                                    request_valid;
  logic [     LANE_W-1:0]                  request_lane;
  logic [SNAP_ADDR_W-1:0]                  request_addr;
  logic                                    request_taken;

  for (genvar j = 0; j < LANES; j++) begin : gen_need
    assign need[j] = (left[j] != '0) && (reserved[j] != RESERVED_W'(DEPTH));
  end

  // Round robin, starting after the lane chosen last
  always_comb begin
    int candidate;
    pick = last_pick;
    for (int step = LANES; step >= 1; step--) begin
      candidate = int'(last_pick) + step;
      if (candidate >= LANES) candidate = candidate - LANES;
      if (need[candidate]) pick = LANE_W'(candidate);
    end
  end

  assign request_taken = request_valid && (code_words || snap.gnt);
  assign choose        = (!request_valid || request_taken) && (need != '0);
  assign chosen        = choose ? (LANES'(1) << pick) : '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      code_words    <= 1'b0;
      chip_high     <= 1'b0;
      pointer       <= '0;
      left          <= '0;
      reserved      <= '0;
      last_pick     <= LANE_W'(LANES - 1);
      request_valid <= 1'b0;
    end else begin
      if (init) begin
        code_words <= code_mode;
        chip_high  <= chip_buffer;
        pointer    <= start_word;
        left       <= word_count;
      end

      for (int j = 0; j < LANES; j++) begin
        if (chosen[j]) begin
          if (code_words && pointer[j] == LAST_CHIP_WORD) begin
            pointer[j] <= '0;
          end else begin
            pointer[j] <= pointer[j] + 1'b1;
          end
          left[j] <= left[j] - 1'b1;
        end
        reserved[j] <= reserved[j] + RESERVED_W'(chosen[j]) - RESERVED_W'(pop[j]);
      end

      if (choose) begin
        request_valid <= 1'b1;
        last_pick     <= pick;
      end else if (request_taken) begin
        request_valid <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (choose) begin
      request_lane <= pick;
      request_addr <= code_words ? SNAP_ADDR_W'(chip_high ? CHIP_WORDS : 0) + pointer[pick] :
          pointer[pick];
    end
  end

  assign snap.req       = request_valid && !code_words;
  assign snap.addr      = request_addr;
  assign chip_read_en   = request_valid && code_words;
  assign chip_read_addr = request_addr[CHIP_RAM_W-1:0];

  // ---------------------------------------------------------------------------
  // Returns
  // ---------------------------------------------------------------------------
  // The chip buffer returns CHIP_LATENCY clocks after a read and the snapshot
  // SNAP_LATENCY clocks after a grant. The lane tags of both run down one
  // line, and each source takes its tag at its own depth.
  localparam int CHIP_LATENCY = 2;
  localparam int TAG_DEPTH = SNAP_LATENCY > CHIP_LATENCY ? SNAP_LATENCY : CHIP_LATENCY;

  logic [CHIP_LATENCY-1:0]             return_valid;
  logic [   TAG_DEPTH-1:0][LANE_W-1:0] return_lane;
  logic                                return_push;
  logic [      LANE_W-1:0]             push_lane;
  logic [  AXI_DATA_W-1:0]             return_data;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      return_valid <= '0;
    end else begin
      return_valid <= {return_valid[CHIP_LATENCY-2:0], request_taken};
    end
  end

  always_ff @(posedge clk) begin
    return_lane <= {return_lane[TAG_DEPTH-2:0], request_lane};
  end

  assign return_push = code_words ? return_valid[CHIP_LATENCY-1] : snap.rvalid;
  assign push_lane   = code_words ? return_lane[CHIP_LATENCY-1] : return_lane[SNAP_LATENCY-1];
  assign return_data = code_words ? chip_read_held : snap.rdata;

  // ---------------------------------------------------------------------------
  // Lane FIFOs
  // ---------------------------------------------------------------------------
  logic [LANES-1:0]                      fifo_push;
  logic [LANES-1:0]                      fifo_ready;
  logic [LANES-1:0][$clog2(DEPTH+1)-1:0] fifo_count;

  for (genvar j = 0; j < LANES; j++) begin : gen_lane
    assign fifo_push[j] = return_push && push_lane == LANE_W'(j);

    aq_fifo #(
        .WIDTH(AXI_DATA_W),
        .DEPTH(DEPTH)
    ) u_words (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (fifo_push[j]),
        .in_ready (fifo_ready[j]),
        .in_data  (return_data),
        .out_valid(head_valid[j]),
        .out_ready(pop[j]),
        .out_data (head_word[j]),
        .count    (fifo_count[j])
    );
  end

  // Credits replace the FIFO status, and chip addresses stay within one code
  logic unused_fetch;
  assign unused_fetch = ^{chip_wr.addr, fifo_ready, fifo_count};

endmodule
