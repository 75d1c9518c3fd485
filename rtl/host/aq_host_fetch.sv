// =============================================================================
// aq_host_fetch.sv  Descriptor and chip fetch into the job queue
// =============================================================================

module aq_host_fetch
  import aq_pkg::*;
#(
    parameter bit WIDEBAND = 1'b0
) (
    input logic clk,
    input logic rst_n,

    // configuration
    input  logic                    enable,
    input  logic [  AXI_ADDR_W-1:0] desc_base,
    input  logic [RING_INDEX_W-1:0] desc_size,
    input  logic [RING_INDEX_W-1:0] desc_prod,
    output logic [RING_INDEX_W-1:0] desc_cons,
    output logic                    busy,

    // AXI4 read channels
    output logic                  m_axi_arvalid,
    input  logic                  m_axi_arready,
    output logic [AXI_ADDR_W-1:0] m_axi_araddr,
    output logic [           7:0] m_axi_arlen,
    input  logic                  m_axi_rvalid,
    output logic                  m_axi_rready,
    input  logic [AXI_DATA_W-1:0] m_axi_rdata,
    input  logic [           1:0] m_axi_rresp,
    input  logic                  m_axi_rlast,

    // chip buffer and jobs
    aq_chip_wr_if.writer chip_wr,
    aq_job_if.host       job
);

  // ---------------------------------------------------------------------------
  // Build figures
  // ---------------------------------------------------------------------------
  localparam int CHIP_WORDS = chip_words_of(WIDEBAND);
  localparam int MAX_T = max_blocks_of(WIDEBAND);
  localparam int QUEUE_DEPTH = 2;
  localparam int MAX_READS = 4;
  localparam int PAGE_BYTES = 4096;
  localparam int BEAT_SHIFT = 3;
  localparam int PAGE_W = 13;
  localparam int BURST_W = PAGE_W - BEAT_SHIFT;
  localparam int CHIP_COUNT_W = $clog2(CHIP_WORDS + 1);
  localparam int OUTSTANDING_W = $clog2(MAX_READS + 1);

  // ---------------------------------------------------------------------------
  // Fetch states
  // ---------------------------------------------------------------------------
  typedef enum logic [2:0] {
    FETCH_IDLE,
    FETCH_DESC_ADDR,
    FETCH_DESC_DATA,
    FETCH_CHECK,
    FETCH_CHIP_WAIT,
    FETCH_CHIPS,
    FETCH_PUSH
  } fetch_state_e;

  typedef struct packed {
    status_e                 status;
    logic [SEQ_W-1:0]        seq;
    logic [RING_INDEX_W-1:0] desc_index;
    logic [JOB_TAG_W-1:0]    tag;
    logic [EPOCH_W-1:0]      start_epoch;
    logic [BLOCKS_W-1:0]     blocks;
    logic [PHASE_W-1:0]      centre_freq;
    logic [RATIO_W-1:0]      ratio;
    logic                    chip_buffer;
  } job_entry_t;

  fetch_state_e                                     state;
  logic         [   DESC_WORDS-1:0][AXI_DATA_W-1:0] desc_words;
  logic         [              1:0]                 desc_beat;
  logic         [ RING_INDEX_W-1:0]                 fetch_index;
  logic                                             read_error;
  logic         [        SEQ_W-1:0]                 seq_next;
  job_entry_t                                       entry;

  logic         [              1:0]                 buffer_busy;
  logic                                             next_buffer;
  logic                                             release_buffer;

  logic         [   AXI_ADDR_W-1:0]                 chip_addr;
  logic         [ CHIP_COUNT_W-1:0]                 chip_words_requested;
  logic         [ CHIP_COUNT_W-1:0]                 chip_words_received;
  logic         [OUTSTANDING_W-1:0]                 outstanding;
  logic         [       PAGE_W-1:0]                 page_distance;
  logic         [      BURST_W-1:0]                 page_beats;
  logic         [      BURST_W-1:0]                 burst_beats;
  logic         [ CHIP_COUNT_W-1:0]                 words_left;

  job_entry_t   [  QUEUE_DEPTH-1:0]                 queue;
  logic         [              1:0]                 queue_count;
  logic                                             queue_push;
  logic                                             queue_pop;

  logic                                             ar_fire;
  logic                                             r_fire;
  logic         [ RING_INDEX_W-1:0]                 cons_next;
  logic                                             reserved_set;
  logic         [     BLOCKS_W-1:0]                 desc_blocks;

  assign ar_fire = m_axi_arvalid && m_axi_arready;
  assign r_fire = m_axi_rvalid && m_axi_rready;

  assign cons_next = (desc_cons + 1'b1 == desc_size) ? '0 : desc_cons + 1'b1;

  // ---------------------------------------------------------------------------
  // Descriptor fields
  // ---------------------------------------------------------------------------
  assign desc_blocks = desc_words[0][38:32];
  assign reserved_set = (|desc_words[0][47:39]) || (|desc_words[1][63:48]) ||
                        (|desc_words[2][63:32]) || (|desc_words[2][2:0]) ||
                        (|desc_words[3]);

  // ---------------------------------------------------------------------------
  // Chip burst sizing
  // ---------------------------------------------------------------------------
  // Bursts stop at 16 beats, at the end of the code and at a 4 KB page
  assign words_left = CHIP_COUNT_W'(CHIP_WORDS) - chip_words_requested;
  assign page_distance = PAGE_W'(PAGE_BYTES) - {1'b0, chip_addr[PAGE_W-2:0]};
  assign page_beats = page_distance[PAGE_W-1:BEAT_SHIFT];

  // Chip addresses are beat aligned
  logic unused_page_bits;
  assign unused_page_bits = ^page_distance[BEAT_SHIFT-1:0];

  always_comb begin
    burst_beats = BURST_W'(MAX_BURST);
    if (page_beats < burst_beats) burst_beats = page_beats;
    if (BURST_W'(words_left) < burst_beats) burst_beats = BURST_W'(words_left);
  end

  // ---------------------------------------------------------------------------
  // Fetch sequence
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state                <= FETCH_IDLE;
      desc_cons            <= '0;
      desc_words           <= '0;
      desc_beat            <= '0;
      fetch_index          <= '0;
      read_error           <= 1'b0;
      seq_next             <= '0;
      entry                <= '0;
      next_buffer          <= 1'b0;
      chip_addr            <= '0;
      chip_words_requested <= '0;
      chip_words_received  <= '0;
      m_axi_arvalid        <= 1'b0;
      m_axi_araddr         <= '0;
      m_axi_arlen          <= '0;
    end else begin
      case (state)
        FETCH_IDLE: begin
          if (enable && desc_cons != desc_prod && queue_count < 2'(QUEUE_DEPTH)) begin
            m_axi_arvalid <= 1'b1;
            m_axi_araddr  <= desc_base + AXI_ADDR_W'({desc_cons, 5'b0});
            m_axi_arlen   <= 8'(DESC_WORDS - 1);
            desc_beat     <= '0;
            read_error    <= 1'b0;
            fetch_index   <= desc_cons;
            state         <= FETCH_DESC_ADDR;
          end
        end

        FETCH_DESC_ADDR: begin
          if (m_axi_arready) begin
            m_axi_arvalid <= 1'b0;
            state         <= FETCH_DESC_DATA;
          end
        end

        FETCH_DESC_DATA: begin
          if (r_fire) begin
            desc_words[desc_beat] <= m_axi_rdata;
            desc_beat             <= desc_beat + 1'b1;
            if (m_axi_rresp != 2'b00) read_error <= 1'b1;
            if (m_axi_rlast) begin
              desc_cons <= cons_next;
              state     <= FETCH_CHECK;
            end
          end
        end

        FETCH_CHECK: begin
          entry             <= '0;
          entry.seq         <= seq_next;
          entry.desc_index  <= fetch_index;
          entry.chip_buffer <= next_buffer;
          seq_next          <= seq_next + 1'b1;
          chip_addr         <= desc_words[2][AXI_ADDR_W-1:0];
          if (read_error) begin
            entry.status <= ST_DESC_ERROR;
            state        <= FETCH_PUSH;
          end else begin
            entry.tag         <= desc_words[0][63:48];
            entry.start_epoch <= desc_words[0][31:0];
            entry.blocks      <= desc_blocks;
            entry.centre_freq <= desc_words[1][31:0];
            entry.ratio       <= desc_words[1][47:32];
            if (desc_blocks == '0 || desc_blocks > BLOCKS_W'(MAX_T) || reserved_set) begin
              entry.status <= ST_BAD_DESCRIPTOR;
              state        <= FETCH_PUSH;
            end else begin
              entry.status <= ST_OK;
              state        <= FETCH_CHIP_WAIT;
            end
          end
        end

        FETCH_CHIP_WAIT: begin
          chip_words_requested <= '0;
          chip_words_received  <= '0;
          read_error           <= 1'b0;
          if (!buffer_busy[next_buffer]) state <= FETCH_CHIPS;
        end

        FETCH_CHIPS: begin
          if (m_axi_arvalid) begin
            if (m_axi_arready) m_axi_arvalid <= 1'b0;
          end else if (chip_words_requested != CHIP_COUNT_W'(CHIP_WORDS) &&
                       outstanding < OUTSTANDING_W'(MAX_READS)) begin
            m_axi_arvalid        <= 1'b1;
            m_axi_araddr         <= chip_addr;
            m_axi_arlen          <= 8'(burst_beats - 1'b1);
            chip_addr            <= chip_addr + AXI_ADDR_W'({burst_beats, 3'b000});
            chip_words_requested <= chip_words_requested + CHIP_COUNT_W'(burst_beats);
          end

          if (r_fire) begin
            chip_words_received <= chip_words_received + 1'b1;
            if (m_axi_rresp != 2'b00) read_error <= 1'b1;
          end

          if (r_fire && chip_words_received == CHIP_COUNT_W'(CHIP_WORDS - 1)) begin
            entry.status <= (read_error || m_axi_rresp != 2'b00) ? ST_CODE_ERROR : ST_OK;
            state        <= FETCH_PUSH;
          end
        end

        FETCH_PUSH: begin
          if (entry.status == ST_OK) next_buffer <= !next_buffer;
          state <= FETCH_IDLE;
        end

        default: state <= FETCH_IDLE;
      endcase
    end
  end

  assign m_axi_rready = (state == FETCH_DESC_DATA) || (state == FETCH_CHIPS);

  // ---------------------------------------------------------------------------
  // Outstanding reads
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) outstanding <= '0;
    else
      outstanding <= outstanding + OUTSTANDING_W'(ar_fire) - OUTSTANDING_W'(r_fire && m_axi_rlast);
  end

  // ---------------------------------------------------------------------------
  // Chip buffer writes
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      chip_wr.valid <= 1'b0;
    end else begin
      chip_wr.valid <= r_fire && state == FETCH_CHIPS;
    end
    chip_wr.buffer <= next_buffer;
    chip_wr.addr   <= CHIP_ADDR_W'(chip_words_received);
    chip_wr.data   <= m_axi_rdata;
  end

  // ---------------------------------------------------------------------------
  // Chip buffer ownership
  // ---------------------------------------------------------------------------
  // A buffer is held from the start of its chip fetch until the sequencer releases
  // it. Jobs take buffers in order, so the release frees the older one.
  logic oldest_buffer;
  assign release_buffer = job.chip_release;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      buffer_busy   <= '0;
      oldest_buffer <= 1'b0;
    end else begin
      if (state == FETCH_CHIP_WAIT && !buffer_busy[next_buffer]) buffer_busy[next_buffer] <= 1'b1;
      if (state == FETCH_PUSH && entry.status == ST_CODE_ERROR) buffer_busy[next_buffer] <= 1'b0;
      if (release_buffer) begin
        buffer_busy[oldest_buffer] <= 1'b0;
        oldest_buffer              <= !oldest_buffer;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Job queue
  // ---------------------------------------------------------------------------
  assign queue_push = state == FETCH_PUSH;
  assign queue_pop  = job.valid && job.ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      queue       <= '0;
      queue_count <= '0;
    end else begin
      if (queue_pop) begin
        queue[0] <= queue[1];
      end
      if (queue_push) begin
        if (queue_pop) queue[queue_count-2'd1] <= entry;
        else queue[queue_count[0]] <= entry;
      end
      queue_count <= queue_count + 2'(queue_push) - 2'(queue_pop);
    end
  end

  assign job.valid       = queue_count != '0;
  assign job.status      = queue[0].status;
  assign job.seq         = queue[0].seq;
  assign job.desc_index  = queue[0].desc_index;
  assign job.tag         = queue[0].tag;
  assign job.start_epoch = queue[0].start_epoch;
  assign job.blocks      = queue[0].blocks;
  assign job.centre_freq = queue[0].centre_freq;
  assign job.ratio       = queue[0].ratio;
  assign job.chip_buffer = queue[0].chip_buffer;

  assign busy            = state != FETCH_IDLE || queue_count != '0;

endmodule
