// =============================================================================
// aq_xf_bank_xbar.sv  Bank routing and lane rotation
// =============================================================================

module aq_xf_bank_xbar
  import aq_pkg::DATA_W;
  import aq_xf_pass_pkg::*;
#(
    parameter int INDEX_W = 10,
    parameter int SIDE_W  = 1
) (
    input logic clk,
    input logic rst_n,
    input logic first_pass,
    input logic last_pass,

    // Input lanes
    input logic                         lane_valid,
    input logic [SLOTS-1:0][DATA_W-1:0] lane_re,
    input logic [SLOTS-1:0][DATA_W-1:0] lane_im,

    // Read steps
    input logic                           side_valid,
    input logic [SIDE_W-1:0]              side,
    input logic [ SLOTS-1:0][ BANK_W-1:0] lane_sel,
    input logic                           rd_valid,
    input logic [ SLOTS-1:0]              rd_enable,
    input logic [ SLOTS-1:0][ BANK_W-1:0] rd_bank,
    input logic [ SLOTS-1:0][INDEX_W-1:0] rd_address,

    // Bank read ports
    output logic [SLOTS-1:0]               ram_rd_en,
    output logic [SLOTS-1:0][ INDEX_W-1:0] ram_rd_addr,
    input  logic [SLOTS-1:0][2*DATA_W-1:0] ram_rd_data,

    // Kernel feed
    output logic                          feed_valid,
    output logic [SIDE_W-1:0]             feed_side,
    output logic [ SLOTS-1:0][DATA_W-1:0] feed_re,
    output logic [ SLOTS-1:0][DATA_W-1:0] feed_im,

    // Write steps
    input  logic                          wr_step,
    input  logic                          wr_final,
    input  logic [SLOTS-1:0][ DATA_W-1:0] wr_re,
    input  logic [SLOTS-1:0][ DATA_W-1:0] wr_im,
    output logic                          step_valid,
    output logic                          step_final,
    output logic [SLOTS-1:0][ DATA_W-1:0] step_re,
    output logic [SLOTS-1:0][ DATA_W-1:0] step_im,
    input  logic                          wr_valid,
    input  logic [SLOTS-1:0]              wr_enable,
    input  logic [SLOTS-1:0][ BANK_W-1:0] wr_bank,
    input  logic [SLOTS-1:0][INDEX_W-1:0] wr_address,

    // Bank write ports
    output logic [SLOTS-1:0]               ram_wr_en,
    output logic [SLOTS-1:0][ INDEX_W-1:0] ram_wr_addr,
    output logic [SLOTS-1:0][2*DATA_W-1:0] ram_wr_data,

    // Output lanes
    input  logic [INDEX_W-1:0]             out_index,
    input  logic [  SLOTS-1:0][BANK_W-1:0] out_sel,
    output logic                           out_valid,
    output logic [INDEX_W-1:0]             out_lane_index,
    output logic [  SLOTS-1:0][DATA_W-1:0] out_re,
    output logic [  SLOTS-1:0][DATA_W-1:0] out_im
);

  // ---------------------------------------------------------------------------
  // Input lanes, two stages to meet the lane order from the address side
  // ---------------------------------------------------------------------------
  logic [SLOTS-1:0][DATA_W-1:0] lane_re_1;
  logic [SLOTS-1:0][DATA_W-1:0] lane_im_1;
  logic [SLOTS-1:0][DATA_W-1:0] lane_re_2;
  logic [SLOTS-1:0][DATA_W-1:0] lane_im_2;
  logic                         lane_valid_1;

  always_ff @(posedge clk) begin
    if (!rst_n) lane_valid_1 <= 1'b0;
    else lane_valid_1 <= lane_valid;
  end

  always_ff @(posedge clk) begin
    if (lane_valid) begin
      lane_re_1 <= lane_re;
      lane_im_1 <= lane_im;
    end
    if (lane_valid_1) begin
      lane_re_2 <= lane_re_1;
      lane_im_2 <= lane_im_1;
    end
  end

  // ---------------------------------------------------------------------------
  // Read requests
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ram_rd_en <= '0;
    end else begin
      for (int b = 0; b < SLOTS; b++) begin
        ram_rd_en[b] <= 1'b0;
        for (int i = 0; i < SLOTS; i++) begin
          if (rd_valid && rd_enable[i] && rd_bank[i] == BANK_W'(b)) ram_rd_en[b] <= 1'b1;
        end
      end
    end
  end

  logic [SLOTS-1:0][INDEX_W-1:0] read_address;

  always_comb begin
    for (int b = 0; b < SLOTS; b++) begin
      read_address[b] = '0;
      for (int i = 0; i < SLOTS; i++) begin
        if (rd_enable[i] && rd_bank[i] == BANK_W'(b)) begin
          read_address[b] = read_address[b] | rd_address[i];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    ram_rd_addr <= read_address;
  end

  // ---------------------------------------------------------------------------
  // Read step alignment with bank data
  // ---------------------------------------------------------------------------
  localparam int SIDE_DELAY = 4;  // side information leads the bank data by 4
  localparam int BANK_DELAY = 3;  // slot banks lead the bank data by 3

  logic [SIDE_DELAY-1:0]                           side_valid_pipe;
  logic [SIDE_DELAY-1:0][  SIDE_W-1:0]             side_pipe;
  logic [BANK_DELAY-1:0][   SLOTS-1:0][BANK_W-1:0] bank_pipe;
  logic [     SLOTS-1:0][2*DATA_W-1:0]             bank_data;

  always_ff @(posedge clk) begin
    if (!rst_n) side_valid_pipe <= '0;
    else side_valid_pipe <= {side_valid_pipe[SIDE_DELAY-2:0], side_valid && !first_pass};
  end

  always_ff @(posedge clk) begin
    side_pipe <= {side_pipe[SIDE_DELAY-2:0], side};
    bank_pipe <= {bank_pipe[BANK_DELAY-2:0], rd_bank};
    if (side_valid_pipe[SIDE_DELAY-2]) bank_data <= ram_rd_data;
  end

  // ---------------------------------------------------------------------------
  // Kernel feed: lanes in the first pass, banks otherwise
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) feed_valid <= 1'b0;
    else feed_valid <= first_pass ? side_valid : side_valid_pipe[SIDE_DELAY-1];
  end

  always_ff @(posedge clk) begin
    if (first_pass && side_valid) begin
      feed_side <= side;
      for (int m = 0; m < SLOTS; m++) begin
        feed_re[m] <= lane_re_2[lane_sel[m]];
        feed_im[m] <= lane_im_2[lane_sel[m]];
      end
    end else if (!first_pass && side_valid_pipe[SIDE_DELAY-1]) begin
      feed_side <= side_pipe[SIDE_DELAY-1];
      for (int i = 0; i < SLOTS; i++) begin
        {feed_im[i], feed_re[i]} <= bank_data[bank_pipe[BANK_DELAY-1][i]];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Write steps, three stages to meet the write banks
  // ---------------------------------------------------------------------------
  localparam int WRITE_DELAY = 3;

  logic [WRITE_DELAY-1:0][SLOTS-1:0][DATA_W-1:0] write_re_pipe;
  logic [WRITE_DELAY-1:0][SLOTS-1:0][DATA_W-1:0] write_im_pipe;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      step_valid <= 1'b0;
      step_final <= 1'b0;
    end else begin
      step_valid <= wr_step;
      step_final <= wr_step && wr_final;
    end
  end

  always_ff @(posedge clk) begin
    write_re_pipe <= {write_re_pipe[WRITE_DELAY-2:0], wr_re};
    write_im_pipe <= {write_im_pipe[WRITE_DELAY-2:0], wr_im};
  end

  assign step_re = write_re_pipe[0];
  assign step_im = write_im_pipe[0];

  // ---------------------------------------------------------------------------
  // Write requests
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ram_wr_en <= '0;
    end else begin
      for (int b = 0; b < SLOTS; b++) begin
        ram_wr_en[b] <= 1'b0;
        for (int i = 0; i < SLOTS; i++) begin
          if (wr_valid && wr_enable[i] && wr_bank[i] == BANK_W'(b)) ram_wr_en[b] <= 1'b1;
        end
      end
    end
  end

  logic [SLOTS-1:0][ INDEX_W-1:0] write_address;
  logic [SLOTS-1:0][2*DATA_W-1:0] write_data;

  always_comb begin
    for (int b = 0; b < SLOTS; b++) begin
      write_address[b] = '0;
      write_data[b]    = '0;
      for (int i = 0; i < SLOTS; i++) begin
        if (wr_enable[i] && wr_bank[i] == BANK_W'(b)) begin
          write_address[b] = write_address[b] | wr_address[i];
          write_data[b] = write_data[b] |
              {write_im_pipe[WRITE_DELAY-1][i], write_re_pipe[WRITE_DELAY-1][i]};
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    ram_wr_addr <= write_address;
    ram_wr_data <= write_data;
  end

  // ---------------------------------------------------------------------------
  // Output lanes: lane j takes butterfly output out_sel[j]
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) out_valid <= 1'b0;
    else out_valid <= step_valid && last_pass;
  end

  always_ff @(posedge clk) begin
    if (step_valid && last_pass) begin
      out_lane_index <= out_index;
      for (int j = 0; j < SLOTS; j++) begin
        out_re[j] <= step_re[out_sel[j]];
        out_im[j] <= step_im[out_sel[j]];
      end
    end
  end

endmodule
