// =============================================================================
// aq_tb_clocks.svh  Engine and front-end clocks of the top-level testbenches
// =============================================================================

// The including module sets CLK_HALF_PS and FE_HALF_PS, and the plusargs
// clk_half_ps and fe_half_ps override them.

  logic clk;
  logic fe_clk;
  int unsigned clk_half_ps;
  int unsigned fe_half_ps;

  /* verilator lint_off ZERODLY */
  initial begin
    clk_half_ps = CLK_HALF_PS;
    void'($value$plusargs("clk_half_ps=%d", clk_half_ps));
    clk = 1'b0;
    forever #(clk_half_ps) clk = ~clk;
  end

  // Front-end clock starts off the engine clock's phase, as it is asynchronous
  initial begin
    fe_half_ps = FE_HALF_PS;
    void'($value$plusargs("fe_half_ps=%d", fe_half_ps));
    fe_clk = 1'b0;
    #(377);
    forever #(fe_half_ps) fe_clk = ~fe_clk;
  end
  /* verilator lint_on ZERODLY */
