// =============================================================================
// aq_tb_pkg.sv  Shared state of the top-level testbench
// =============================================================================

// Testbench state carries declared start values, because every run begins
// with all variables randomized.
/* verilator lint_off PROCASSINIT */

package aq_tb_pkg;

  // ---------------------------------------------------------------------------
  // Run state
  // ---------------------------------------------------------------------------
  longint unsigned cycle = '0;
  int log_fd = '0;
  int errors = '0;
  int points = '0;

  // ---------------------------------------------------------------------------
  // Transform monitor
  // ---------------------------------------------------------------------------
  int unsigned xform_starts = '0;
  int unsigned xform_dones = '0;
  int unsigned xform_monitors = '0;

  // ---------------------------------------------------------------------------
  // Memory model
  // ---------------------------------------------------------------------------
  localparam int ERROR_SLOTS = 8;

  typedef struct {
    bit          active;
    bit          write;
    logic [31:0] low;
    logic [31:0] high;
    logic [1:0]  resp;
    int          count;
  } error_range_t;

  logic [63:0] memory[longint unsigned];
  error_range_t error_ranges[ERROR_SLOTS];

  // backpressure, in per mille of cycles without ready or valid
  int unsigned bp_ar = '0;
  int unsigned bp_r = '0;
  int unsigned bp_aw = '0;
  int unsigned bp_w = '0;
  int unsigned bp_b = '0;
  int unsigned read_latency_min = '0;
  int unsigned read_latency_max = '0;
  int unsigned write_latency_min = '0;
  int unsigned write_latency_max = '0;

  // progress seen by the command thread
  int unsigned read_beat = '0;
  bit read_active = '0;
  int unsigned write_beat = '0;
  bit write_active = '0;
  logic [31:0] watch_low = '0;
  logic [31:0] watch_high = '0;
  int unsigned watch_hits = '0;

  // Reads in this range are descriptor reads, all others chip reads
  logic [31:0] desc_low = '0;
  logic [31:0] desc_high = '0;

  // ---------------------------------------------------------------------------
  // Front end
  // ---------------------------------------------------------------------------
  typedef enum int {
    FE_PLAY,
    FE_RESET
  } fe_kind_e;

  typedef struct {
    fe_kind_e    kind;
    int          file;
    longint      first;
    longint      count;
    int unsigned gap;
    bit          junk;
    bit          release_junk;
  } fe_action_t;

  fe_action_t fe_actions[$];
  bit fe_busy = '0;
  longint unsigned fe_sent = '0;
  string case_dir;

  // ---------------------------------------------------------------------------
  // Reporting
  // ---------------------------------------------------------------------------
  localparam int MAX_ERRORS = 100;

  // Stop a run that is failing everywhere rather than flood the log
  function automatic void fail(input string text);
    errors++;
    $display("TB_ERROR %0d: %s", cycle, text);
    if (log_fd != 0) $fwrite(log_fd, "ERROR %0d %s\n", cycle, text);
    if (errors >= MAX_ERRORS) begin
      $display("TB_DONE errors=%0d cycles=%0d stopped=1", errors, cycle);
      if (log_fd != 0) $fclose(log_fd);
      $finish;
    end
  endfunction

  function automatic void note(input string text);
    if (log_fd != 0) $fwrite(log_fd, "%s\n", text);
  endfunction

  function automatic bit chance(input int unsigned per_mille);
    return $urandom_range(999) < per_mille;
  endfunction

  function automatic int unsigned pick(input int unsigned low, input int unsigned high);
    return (high > low) ? $urandom_range(high, low) : low;
  endfunction

endpackage
