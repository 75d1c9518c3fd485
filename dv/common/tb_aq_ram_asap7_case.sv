// =============================================================================
// tb_aq_ram_asap7_case.sv  Tiled RAM against the behavioral wrapper
// =============================================================================

module tb_aq_ram_asap7_case #(
    parameter int CASE,
    parameter bit ONE_PORT,
    parameter int DEPTH,
    parameter int WIDTH,
    parameter int READ_LATENCY,
    parameter int CYCLES,
    parameter int SEED
) (
    input  logic clk,
    output logic done,
    output int   errors,
    output int   compared
);

  localparam int ADDR_W = $clog2(DEPTH);
  localparam int WINDOW = 96;

  logic              en;
  logic              we;
  logic [ADDR_W-1:0] addr;
  logic              wr_en;
  logic [ADDR_W-1:0] wr_addr;
  logic              rd_en;
  logic [ADDR_W-1:0] rd_addr;
  logic [ WIDTH-1:0] wr_data;
  logic [ WIDTH-1:0] model_rd_data;
  logic [ WIDTH-1:0] tiled_rd_data;

  // ---------------------------------------------------------------------------
  // Both views of one RAM
  // ---------------------------------------------------------------------------
  if (ONE_PORT) begin : gen_sp
    aq_ram_sp #(
        .DEPTH       (DEPTH),
        .WIDTH       (WIDTH),
        .READ_LATENCY(READ_LATENCY)
    ) u_model (
        .clk    (clk),
        .en     (en),
        .we     (we),
        .addr   (addr),
        .wr_data(wr_data),
        .rd_data(model_rd_data)
    );

    aq_ram_sp_asap7 #(
        .DEPTH       (DEPTH),
        .WIDTH       (WIDTH),
        .READ_LATENCY(READ_LATENCY)
    ) u_tiled (
        .clk    (clk),
        .en     (en),
        .we     (we),
        .addr   (addr),
        .wr_data(wr_data),
        .rd_data(tiled_rd_data)
    );
  end else begin : gen_1r1w
    aq_ram_1r1w #(
        .DEPTH(DEPTH),
        .WIDTH(WIDTH)
    ) u_model (
        .clk    (clk),
        .wr_en  (wr_en),
        .wr_addr(wr_addr),
        .wr_data(wr_data),
        .rd_en  (rd_en),
        .rd_addr(rd_addr),
        .rd_data(model_rd_data)
    );

    aq_ram_1r1w_asap7 #(
        .DEPTH(DEPTH),
        .WIDTH(WIDTH)
    ) u_tiled (
        .clk    (clk),
        .wr_en  (wr_en),
        .wr_addr(wr_addr),
        .wr_data(wr_data),
        .rd_en  (rd_en),
        .rd_addr(rd_addr),
        .rd_data(tiled_rd_data)
    );
  end

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------
  // Addresses come from a window that jumps now and then, so reads hit written
  // words in every macro row, and one address in four has a random bit flipped
  // so words that share low address bits meet. A read is checked only once its
  // word has been written, because the two views start with different contents.
  // Both views are compared with the words the testbench wrote, READ_LATENCY
  // clocks after the read.
  bit                      written     [       DEPTH];
  logic        [WIDTH-1:0] stored      [       DEPTH];
  int unsigned             window_base;
  int unsigned             cycle;
  bit                      last_known;
  logic        [WIDTH-1:0] last_word;
  bit                      read_pending[READ_LATENCY];
  bit                      read_known  [READ_LATENCY];
  logic        [WIDTH-1:0] read_word   [READ_LATENCY];

  function automatic logic [ADDR_W-1:0] pick_address();
    int unsigned address;
    address = (window_base + $urandom_range(WINDOW - 1)) % DEPTH;
    if ($urandom_range(3) == 0) begin
      address = (address ^ (1 << $urandom_range(ADDR_W - 1))) % DEPTH;
    end
    return ADDR_W'(address);
  endfunction

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word;
    for (int i = 0; i < WIDTH; i += 32) begin
      word = (word << 32) | WIDTH'($urandom);
    end
    return word;
  endfunction

  int run_seed;

  initial begin
    if (!$value$plusargs("seed=%d", run_seed)) begin
      run_seed = 0;
    end
    void'($urandom(SEED + 1000 * run_seed));
    done        = 1'b0;
    errors      = 0;
    compared    = 0;
    window_base = 0;
    last_known  = 1'b0;
    last_word   = '0;
    for (int stage = 0; stage < READ_LATENCY; stage++) begin
      read_pending[stage] = 1'b0;
      read_known[stage]   = 1'b0;
      read_word[stage]    = '0;
    end
    en      = 1'b0;
    we      = 1'b0;
    wr_en   = 1'b0;
    rd_en   = 1'b0;
    addr    = '0;
    wr_addr = '0;
    rd_addr = '0;
    wr_data = '0;

    for (cycle = 0; cycle < CYCLES; cycle++) begin
      if ($urandom_range(999) < 3) begin
        window_base = $urandom_range(DEPTH - 1);
      end
      en      = $urandom_range(3) != 0;
      we      = $urandom_range(1) == 1;
      addr    = pick_address();
      wr_en   = $urandom_range(1) == 1;
      wr_addr = pick_address();
      rd_en   = $urandom_range(2) != 0;
      rd_addr = pick_address();
      wr_data = random_word();

      // Reads in flight
      for (int stage = READ_LATENCY - 1; stage > 0; stage--) begin
        read_pending[stage] = read_pending[stage-1];
        read_known[stage]   = read_known[stage-1];
        read_word[stage]    = read_word[stage-1];
      end

      // A read sees the words written before this edge
      if (ONE_PORT) begin
        read_pending[0] = en && !we;
        read_known[0]   = written[addr];
        read_word[0]    = stored[addr];
        if (en && we) begin
          written[addr] = 1'b1;
          stored[addr]  = wr_data;
        end
      end else begin
        read_pending[0] = rd_en;
        read_known[0]   = written[rd_addr];
        read_word[0]    = stored[rd_addr];
        if (wr_en) begin
          written[wr_addr] = 1'b1;
          stored[wr_addr]  = wr_data;
        end
      end

      @(posedge clk);
      #1;

      // Held output is compared too, for as long as the last read was known
      if (read_pending[READ_LATENCY-1]) begin
        last_known = read_known[READ_LATENCY-1];
        last_word  = read_word[READ_LATENCY-1];
      end
      if (last_known) begin
        compared++;
        if (tiled_rd_data !== last_word || model_rd_data !== last_word) begin
          errors++;
          if (errors <= 10) begin
            $display("ERROR: case %0d cycle %0d: tiled %h, model %h, written %h", CASE, cycle,
                     tiled_rd_data, model_rd_data, last_word);
          end
        end
      end
    end
    done = 1'b1;
  end

endmodule
