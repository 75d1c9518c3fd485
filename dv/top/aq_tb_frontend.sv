// =============================================================================
// aq_tb_frontend.sv  Front-end model playing sample files
// =============================================================================

module aq_tb_frontend
  import aq_tb_pkg::*;
#(
    parameter int RESET_CYCLES = 8
) (
    input  logic       fe_clk,
    output logic       fe_rst_n,
    output logic       fe_valid,
    output logic [7:0] fe_data
);

  // Samples presented while fe_rst_n is low must never reach the snapshot
  localparam logic [7:0] JUNK = 8'h55;

  // The engine takes its first sample after fe_rst_n at this edge, counting
  // the edge that samples fe_rst_n high as edge 1
  localparam int FIRST_TAKEN_EDGE = 8;

  int files[int];

  // Sample on fe_data, file -1 for junk
  int presented_file = -1;
  longint presented_index = -1;

  // Sample a reset expects at FIRST_TAKEN_EDGE, checked when the counts differ
  int expected_file;
  longint expected_index;
  int unsigned armed_count = 0;
  int unsigned checked_count = 0;
  int edges_released = 0;

  // Clock count at the latest rising edge of fe_clk
  longint unsigned edge_cycle = 0;

  always @(posedge fe_clk) edge_cycle = cycle;

  function automatic int open_file(input int index);
    if (!files.exists(index)) begin
      string path;
      path = $sformatf("%s/samples_%0d.bin", case_dir, index);
      files[index] = $fopen(path, "rb");
      if (files[index] == 0) fail($sformatf("cannot open %s", path));
    end
    return files[index];
  endfunction

  always @(posedge fe_clk) begin
    if (!fe_rst_n) begin
      edges_released = 0;
    end else if (edges_released < FIRST_TAKEN_EDGE) begin
      edges_released++;
      if (edges_released == FIRST_TAKEN_EDGE && armed_count != checked_count) begin
        checked_count = armed_count;
        if (!fe_valid)
          fail($sformatf(
               "no sample at edge %0d after fe_rst_n, the test expects file %0d sample %0d",
               FIRST_TAKEN_EDGE,
               expected_file,
               expected_index
               ));
        else if (presented_file != expected_file || presented_index != expected_index)
          fail($sformatf(
               "file %0d sample %0d at edge %0d after fe_rst_n, the test expects file %0d sample %0d",
               presented_file,
               presented_index,
               FIRST_TAKEN_EDGE,
               expected_file,
               expected_index
               ));
        else
          $display(
              "FE_FIRST %0d: file %0d sample %0d at edge %0d after fe_rst_n",
              cycle,
              presented_file,
              presented_index,
              FIRST_TAKEN_EDGE
          );
      end
    end
  end

  initial begin
    fe_rst_n = 1'b0;
    fe_valid = 1'b0;
    fe_data  = '0;
    fe_busy  = 1'b1;
    repeat (RESET_CYCLES) @(negedge fe_clk);
    fe_rst_n = 1'b1;

    forever begin
      if (fe_actions.size() == 0) begin
        fe_busy  = 1'b0;
        fe_valid = 1'b0;
        @(negedge fe_clk);
      end else begin
        fe_action_t action;
        fe_busy = 1'b1;
        action  = fe_actions.pop_front();
        case (action.kind)

          // Play part of a sample file, one byte per sample
          FE_PLAY: begin
            int fd;
            longint remaining;
            fd = open_file(action.file);
            if ($fseek(fd, 32'(action.first), 0) != 0)
              fail($sformatf("cannot seek sample file %0d to %0d", action.file, action.first));
            remaining = action.count;
            while (remaining > 0) begin
              if (chance(action.gap)) begin
                fe_valid = 1'b0;
              end else begin
                int c;
                c = $fgetc(fd);
                if (c < 0) begin
                  fail($sformatf(
                       "sample file %0d ends before sample %0d",
                       action.file,
                       action.first + action.count - remaining
                       ));
                  remaining = 0;
                  fe_valid  = 1'b0;
                end else begin
                  fe_valid = 1'b1;
                  fe_data = 8'(c);
                  presented_file = action.file;
                  presented_index = action.first + action.count - remaining;
                  fe_sent++;
                  remaining--;
                end
              end
              @(negedge fe_clk);
            end

            // The rising edge just passed took the play's last sample
            if (action.count > 0)
              note($sformatf(
                   "FELAST %0d %0d %0d", edge_cycle, action.file, action.first + action.count - 1));
          end

          // Reset, with junk samples offered throughout
          FE_RESET: begin
            fe_rst_n = 1'b0;
            note($sformatf("FERST %0d 0", cycle));
            presented_file  = -1;
            presented_index = -1;
            if (armed_count != checked_count)
              fail("a reset starts before the sample expected after the previous one");
            if (action.first >= 0) begin
              expected_file  = action.file;
              expected_index = action.first;
              armed_count++;
            end
            for (longint i = 0; i < action.count; i++) begin
              fe_valid = action.junk;
              fe_data  = JUNK;
              @(negedge fe_clk);
            end
            fe_rst_n = 1'b1;
            fe_valid = action.release_junk;
            note($sformatf("FERST %0d 1", cycle));

            // The edge that samples fe_rst_n high carries no sample, as after an AXI
            // reset, unless the test offers junk there to try the first-cycle request
            @(negedge fe_clk);
          end

          default: fail("unknown front-end action");
        endcase
      end
    end
  end

endmodule
