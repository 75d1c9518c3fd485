// =============================================================================
// aq_xf_kernel_harness.sv  File-driven harness for one transform kernel
// =============================================================================

module aq_xf_kernel_harness #(
    parameter string NAME     = "r5_625",
    parameter int    KIND     = 0,
    parameter int    N2       = 625,
    parameter int    POINTS   = 5,
    parameter int    TWIDDLES = 4,
    parameter int    TW_W     = 10,
    parameter int    TAG_W    = 16
) (
    input  logic clk,
    output logic finished,
    output int   errors
);

  import aq_pkg::DATA_W;
  import aq_pkg::SHIFT_W;

  // Kernel kinds
  localparam int KIND_R5 = 0;
  localparam int KIND_P8 = 1;
  localparam int KIND_P16 = 2;
  localparam int KIND_P2 = 3;

  localparam int TW_SLOTS = (TWIDDLES > 0) ? TWIDDLES : 1;
  localparam int DRAIN_CYCLES = 64;
  localparam int MAX_REPORTS = 10;

  logic rst_n;
  logic in_valid;
  logic [TAG_W-1:0] in_tag;
  logic signed [SHIFT_W-1:0] in_shift;
  logic [POINTS-1:0][DATA_W-1:0] in_re;
  logic [POINTS-1:0][DATA_W-1:0] in_im;
  // The 8- and 16-point kernels take no twiddles, so nothing reads them there
  /* verilator lint_off UNUSEDSIGNAL */
  logic [TW_SLOTS-1:0][TW_W-1:0] in_twiddle;
  /* verilator lint_on UNUSEDSIGNAL */

  logic out_valid;
  logic [TAG_W-1:0] out_tag;
  logic out_sat;
  logic [POINTS-1:0][DATA_W-1:0] out_re;
  logic [POINTS-1:0][DATA_W-1:0] out_im;

  int stim_fd;
  int out_fd;
  bit stim_done;
  int drain_count;
  longint cycle;
  int accepted;
  int produced;
  int latency;
  int burst;
  int longest_burst;
  logic [TAG_W-1:0] pending_tag[$];
  longint pending_cycle[$];

  // ---------------------------------------------------------------------------
  // Kernel under test
  // ---------------------------------------------------------------------------
  if (KIND == KIND_R5) begin : g_r5
    aq_xf_r5 #(
        .TAG_W(TAG_W),
        .N2   (N2)
    ) u_dut (
        .clk       (clk),
        .rst_n     (rst_n),
        .in_valid  (in_valid),
        .in_tag    (in_tag),
        .in_shift  (in_shift),
        .in_re     (in_re),
        .in_im     (in_im),
        .in_twiddle(in_twiddle),
        .out_valid (out_valid),
        .out_tag   (out_tag),
        .out_sat   (out_sat),
        .out_re    (out_re),
        .out_im    (out_im)
    );
  end else if (KIND == KIND_P8) begin : g_p8
    aq_xf_p8 #(
        .TAG_W(TAG_W)
    ) u_dut (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (in_valid),
        .in_tag   (in_tag),
        .in_shift (in_shift),
        .in_re    (in_re),
        .in_im    (in_im),
        .out_valid(out_valid),
        .out_tag  (out_tag),
        .out_sat  (out_sat),
        .out_re   (out_re),
        .out_im   (out_im)
    );
  end else if (KIND == KIND_P16) begin : g_p16
    aq_xf_p16 #(
        .TAG_W(TAG_W)
    ) u_dut (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (in_valid),
        .in_tag   (in_tag),
        .in_shift (in_shift),
        .in_re    (in_re),
        .in_im    (in_im),
        .out_valid(out_valid),
        .out_tag  (out_tag),
        .out_sat  (out_sat),
        .out_re   (out_re),
        .out_im   (out_im)
    );
  end else if (KIND == KIND_P2) begin : g_p2
    aq_xf_p2 #(
        .TAG_W(TAG_W)
    ) u_dut (
        .clk       (clk),
        .rst_n     (rst_n),
        .in_valid  (in_valid),
        .in_tag    (in_tag),
        .in_shift  (in_shift),
        .in_re     (in_re),
        .in_im     (in_im),
        .in_twiddle(in_twiddle),
        .out_valid (out_valid),
        .out_tag   (out_tag),
        .out_sat   (out_sat),
        .out_re    (out_re),
        .out_im    (out_im)
    );
  end else begin : g_bad_kind
    $error("aq_xf_kernel_harness: unknown KIND");
  end

  // ---------------------------------------------------------------------------
  // Files
  // ---------------------------------------------------------------------------
  initial begin
    string dir;
    if (!$value$plusargs("stim_dir=%s", dir)) begin
      $fatal(1, "%s: +stim_dir=<directory> is required", NAME);
    end
    stim_fd = $fopen({dir, "/", NAME, "_stim.txt"}, "r");
    if (stim_fd == 0) begin
      $fatal(1, "%s: cannot open %s/%s_stim.txt", NAME, dir, NAME);
    end
    out_fd = $fopen({dir, "/", NAME, "_out.txt"}, "w");
    if (out_fd == 0) begin
      $fatal(1, "%s: cannot open %s/%s_out.txt", NAME, dir, NAME);
    end
  end

  function automatic int read_field();
    int value;
    int count;
    count = $fscanf(stim_fd, "%d", value);
    if (count != 1) begin
      $fatal(1, "%s: malformed stimulus line at cycle %0d", NAME, cycle);
    end
    return value;
  endfunction

  function automatic void report(input string message);
    errors++;
    if (errors <= MAX_REPORTS) begin
      $display("ERROR %s cycle %0d: %s", NAME, cycle, message);
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Drive, record and check order and latency
  // ---------------------------------------------------------------------------
  // Outputs are taken before the reset flush and the new input, the same
  // order in which the kernel's registers see them at this edge.
  initial begin
    cycle         = 0;
    errors        = 0;
    accepted      = 0;
    produced      = 0;
    latency       = -1;
    burst         = 0;
    longest_burst = 0;
    drain_count   = 0;
    stim_done     = 1'b0;
    finished      = 1'b0;
    rst_n         = 1'b0;
    in_valid      = 1'b0;
    in_tag        = '0;
    in_shift      = '0;
    in_re         = '0;
    in_im         = '0;
    in_twiddle    = '0;

    forever begin
      @(posedge clk);
      cycle++;
      check_output();

      if (!rst_n) begin
        pending_tag.delete();
        pending_cycle.delete();
      end else if (in_valid) begin
        accepted++;
        pending_tag.push_back(in_tag);
        pending_cycle.push_back(cycle);
      end

      drive_next();

      if (stim_done && !finished) begin
        drain_count++;
        if (drain_count >= DRAIN_CYCLES) begin
          if (pending_tag.size() != 0) begin
            report($sformatf("%0d inputs never came out", pending_tag.size()));
          end
          $fclose(out_fd);
          $display("KERNEL %s accepted=%0d produced=%0d latency=%0d longest_burst=%0d errors=%0d",
                   NAME, accepted, produced, latency, longest_burst, errors);
          finished = 1'b1;
        end
      end
    end
  end

  task automatic check_output();
    if (!out_valid) begin
      burst = 0;
      return;
    end
    produced++;
    burst++;
    if (burst > longest_burst) longest_burst = burst;
    $fwrite(out_fd, "%0d %0d %0d", cycle, out_tag, out_sat);
    for (int k = 0; k < POINTS; k++) $fwrite(out_fd, " %0d", $signed(out_re[k]));
    for (int k = 0; k < POINTS; k++) $fwrite(out_fd, " %0d", $signed(out_im[k]));
    $fwrite(out_fd, "\n");
    if (pending_tag.size() == 0) begin
      report($sformatf("output tag %0d with nothing in flight", out_tag));
      return;
    end
    if (out_tag != pending_tag[0]) begin
      report($sformatf("output tag %0d, expected %0d", out_tag, pending_tag[0]));
    end
    if (latency < 0) begin
      latency = int'(cycle - pending_cycle[0]);
    end else if (longint'(latency) != cycle - pending_cycle[0]) begin
      report($sformatf("latency %0d, expected %0d", cycle - pending_cycle[0], latency));
    end
    void'(pending_tag.pop_front());
    void'(pending_cycle.pop_front());
  endtask

  task automatic drive_next();
    int first;
    if (stim_done || $fscanf(stim_fd, "%d", first) != 1) begin
      stim_done = 1'b1;
      rst_n    <= 1'b1;
      in_valid <= 1'b0;
      return;
    end
    rst_n    <= first != 0;
    in_valid <= read_field() != 0;
    in_tag   <= TAG_W'(read_field());
    in_shift <= SHIFT_W'(read_field());
    for (int k = 0; k < POINTS; k++) in_re[k] <= DATA_W'(read_field());
    for (int k = 0; k < POINTS; k++) in_im[k] <= DATA_W'(read_field());
    for (int t = 0; t < TWIDDLES; t++) in_twiddle[t] <= TW_W'(read_field());
  endtask

endmodule
