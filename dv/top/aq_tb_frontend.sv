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

  int files[int];

  function automatic int open_file(input int index);
    if (!files.exists(index)) begin
      string path;
      path = $sformatf("%s/samples_%0d.bin", case_dir, index);
      files[index] = $fopen(path, "rb");
      if (files[index] == 0) fail($sformatf("cannot open %s", path));
    end
    return files[index];
  endfunction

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
                  fe_data  = 8'(c);
                  fe_sent++;
                  remaining--;
                end
              end
              @(negedge fe_clk);
            end
          end

          // Reset, with junk samples offered throughout
          FE_RESET: begin
            fe_rst_n = 1'b0;
            note($sformatf("FERST %0d 0", cycle));
            for (longint i = 0; i < action.count; i++) begin
              fe_valid = action.junk;
              fe_data  = JUNK;
              @(negedge fe_clk);
            end
            fe_rst_n = 1'b1;
            fe_valid = 1'b0;
            note($sformatf("FERST %0d 1", cycle));

            // The edge that samples fe_rst_n high carries no sample, as after an AXI reset
            @(negedge fe_clk);
          end

          default: fail("unknown front-end action");
        endcase
      end
    end
  end

endmodule
