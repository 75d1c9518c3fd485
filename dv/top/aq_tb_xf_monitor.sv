// =============================================================================
// aq_tb_xf_monitor.sv  Transform recorder and protocol checker
// =============================================================================

// Testbench processes keep their own state in blocking assignments. Signals
// into the design are driven with nonblocking assignments.
/* verilator lint_off BLKSEQ */

// Testbench state carries declared start values, because every run begins
// with all variables randomized.
/* verilator lint_off PROCASSINIT */

module aq_tb_xf_monitor
  import aq_pkg::*;
  import aq_tb_pkg::*;
(
    input logic                  clk,
    input logic                  rst_n,
          aq_xform_ctl_if.engine ctl,
          aq_lane_if.sink        in_lane,
          aq_lane_if.source      out_lane
);

  // ---------------------------------------------------------------------------
  // Event records, thirteen 32-bit words each
  // ---------------------------------------------------------------------------
  localparam int unsigned TAG_START = 32'h5846_0001;
  localparam int unsigned TAG_IN = 32'h5846_0002;
  localparam int unsigned TAG_OUT = 32'h5846_0003;
  localparam int unsigned TAG_DONE = 32'h5846_0004;
  localparam int unsigned TAG_ABANDON = 32'h5846_0005;

  int fd = 0;
  int unsigned open_seq[$];
  int unsigned in_seq = 0;
  int unsigned in_count = 0;
  bit in_open = 1'b0;
  int unsigned out_count = 0;
  int first_out_exp = 0;
  longint unsigned last_out_cycle = 0;
  longint unsigned first_in_cycle[int unsigned];
  bit out_seen[int unsigned];

  function automatic void emit(input int unsigned tag, input int unsigned seq, input int unsigned a,
                               input int unsigned b, input int unsigned c, input int unsigned d,
                               input int unsigned e, input int unsigned f, input int unsigned g,
                               input int unsigned h, input int unsigned i, input int unsigned j,
                               input int unsigned k);
    if (fd != 0)
      $fwrite(fd, "%u%u%u%u%u%u%u%u%u%u%u%u%u", tag, seq, a, b, c, d, e, f, g, h, i, j, k);
  endfunction

  function automatic int unsigned lane(input logic [DATA_W-1:0] value);
    return int'($signed(value));
  endfunction

  initial begin
    string path;
    xform_monitors++;
    if (xform_monitors > 1) fail("more than one aq_transform instance to monitor");
    if ($value$plusargs("xf=%s", path)) begin
      fd = $fopen(path, "wb");
      if (fd == 0) fail($sformatf("cannot open %s", path));
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      if (in_open || open_seq.size() > 0) begin
        foreach (open_seq[q])
        emit(TAG_ABANDON, open_seq[q], cycle[31:0], cycle[63:32], 0, 0, 0, 0, 0, 0, 0, 0, 0);
        note($sformatf("XFRESET %0d %0d", cycle, open_seq.size()));
      end
      open_seq.delete();
      first_in_cycle.delete();
      in_open   = 1'b0;
      in_count  = 0;
      out_count = 0;
      out_seen.delete();
    end else begin

      // Start
      if (ctl.start) begin
        if (!ctl.ready) fail("transform start while not ready");
        if (in_open && in_count != 32'(points / LANES))
          fail($sformatf(
               "transform %0d started after %0d of %0d input beats",
               xform_starts,
               in_count,
               points / LANES
               ));
        in_seq   = xform_starts;
        in_open  = 1'b1;
        in_count = 0;
        open_seq.push_back(in_seq);
        emit(TAG_START, in_seq, cycle[31:0], cycle[63:32], int'(ctl.in_shift), int'(ctl.in_exp), 0,
             0, 0, 0, 0, 0, 0);
        xform_starts++;
      end

      // Input beats arrive in index order after the start
      if (in_lane.valid) begin
        if (!in_open || ctl.start) begin
          fail("transform input beat outside a transform");
        end else begin
          if (32'(in_lane.index) != in_count)
            fail($sformatf(
                 "transform %0d input index %0d, expected %0d", in_seq, in_lane.index, in_count));
          if (in_count >= 32'(points / LANES))
            fail($sformatf("transform %0d has more than %0d input beats", in_seq, points / LANES));
          if (in_count == 0) first_in_cycle[in_seq] = cycle;
          emit(TAG_IN, in_seq, 32'(in_lane.index), lane(in_lane.re[0]), lane(in_lane.re[1]), lane(
               in_lane.re[2]), lane(in_lane.re[3]), lane(in_lane.re[4]), lane(in_lane.im[0]), lane(
               in_lane.im[1]), lane(in_lane.im[2]), lane(in_lane.im[3]), lane(in_lane.im[4]));
          in_count++;
        end
      end

      // Output beats, each index once, for the oldest open transform
      if (out_lane.valid) begin
        if (open_seq.size() == 0) begin
          fail("transform output beat with no transform open");
        end else begin
          if (out_count == 0) first_out_exp = int'(ctl.out_exp);
          if (out_seen.exists(32'(out_lane.index)))
            fail($sformatf("transform %0d output index %0d twice", open_seq[0], out_lane.index));
          if (32'(out_lane.index) >= 32'(points / LANES))
            fail($sformatf(
                 "transform %0d output index %0d out of range", open_seq[0], out_lane.index));
          out_seen[32'(out_lane.index)] = 1'b1;
          emit(TAG_OUT, open_seq[0], 32'(out_lane.index), lane(out_lane.re[0]), lane(out_lane.re[1]
               ), lane(out_lane.re[2]), lane(out_lane.re[3]), lane(out_lane.re[4]), lane(
               out_lane.im[0]), lane(out_lane.im[1]), lane(out_lane.im[2]), lane(out_lane.im[3]),
               lane(out_lane.im[4]));
          out_count++;
          last_out_cycle = cycle;
        end
      end

      // Done follows the last output beat by one cycle
      if (ctl.done) begin
        if (open_seq.size() == 0) begin
          fail("transform done with no transform open");
        end else begin
          int unsigned seq;
          longint unsigned first;
          seq = open_seq.pop_front();
          if (out_count != 32'(points / LANES))
            fail($sformatf(
                 "transform %0d done after %0d of %0d output beats", seq, out_count, points / LANES
                 ));
          if (last_out_cycle + 1 != cycle)
            fail($sformatf(
                 "transform %0d done %0d cycles after its last output beat",
                 seq,
                 cycle - last_out_cycle
                 ));
          if (int'(ctl.out_exp) != first_out_exp)
            fail($sformatf(
                 "transform %0d out_exp changed from %0d to %0d before done",
                 seq,
                 first_out_exp,
                 int'(ctl.out_exp)
                 ));
          // Span from the first input beat to the last output beat
          first = first_in_cycle.exists(seq) ? first_in_cycle[seq] : 0;
          emit(TAG_DONE, seq, cycle[31:0], cycle[63:32], int'(ctl.out_exp), 32'(ctl.done_sat),
               in_count, out_count, first_out_exp, first[31:0], first[63:32], last_out_cycle[31:0],
               last_out_cycle[63:32]);
          first_in_cycle.delete(seq);
          if (seq == in_seq) in_open = 1'b0;
          out_count = 0;
          out_seen.delete();
          xform_dones++;
        end
      end
    end
  end

endmodule

bind aq_transform aq_tb_xf_monitor u_tb_xf_monitor (
    .clk     (clk),
    .rst_n   (rst_n),
    .ctl     (ctl),
    .in_lane (in_lane),
    .out_lane(out_lane)
);
