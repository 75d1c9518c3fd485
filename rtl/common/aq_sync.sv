// =============================================================================
// aq_sync.sv  Synchronizer chain
// =============================================================================

module aq_sync #(
    parameter int               WIDTH       = 1,
    parameter int               STAGES      = 2,
    parameter logic [WIDTH-1:0] RESET_VALUE = '0
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic [WIDTH-1:0] d,
    output logic [WIDTH-1:0] q
);

  logic [STAGES-1:0][WIDTH-1:0] stage;

  if (STAGES < 2) begin : gen_stages_check
    $error("aq_sync needs at least two stages");
  end

`ifdef AQ_SYNC_JITTER
  // ---------------------------------------------------------------------------
  // Metastability model, simulation only
  // ---------------------------------------------------------------------------
  // A bit that changed less than AQ_SYNC_JITTER time units before the edge
  // settles to its old value at random, so crossings see the extra clock of
  // latency per bit that silicon can give them.
  logic    [WIDTH-1:0] d_shadow = '0;
  logic    [WIDTH-1:0] d_before = '0;
  realtime             changed_at    [WIDTH];

  initial begin
    for (int i = 0; i < WIDTH; i++) begin
      changed_at[i] = -1.0e9;
    end
  end

  always @(d) begin
    for (int i = 0; i < WIDTH; i++) begin
      if (d[i] !== d_shadow[i]) begin
        d_before[i]   = d_shadow[i];
        changed_at[i] = $realtime;
      end
    end
    d_shadow = d;
  end
`endif

  // ---------------------------------------------------------------------------
  // Chain
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int i = 0; i < STAGES; i++) begin
        stage[i] <= RESET_VALUE;
      end
    end else begin
      stage[0] <= d;
      for (int i = 1; i < STAGES; i++) begin
        stage[i] <= stage[i-1];
      end
`ifdef AQ_SYNC_JITTER
      for (int i = 0; i < WIDTH; i++) begin
        if ($realtime - changed_at[i] < `AQ_SYNC_JITTER && $urandom_range(1) == 1) begin
          stage[0][i] <= d_before[i];
        end
      end
`endif
    end
  end

  assign q = stage[STAGES-1];

endmodule
