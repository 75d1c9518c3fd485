// =============================================================================
// aq_detect_lane.sv  Power and accumulator update for one lane
// =============================================================================

module aq_detect_lane
  import aq_pkg::*;
#(
    parameter int BEATS    = 1000,
    parameter int DEPTH    = 7000,
    parameter int ACC_W    = 30,
    parameter int AMOUNT_W = 6,
    localparam int INDEX_W = $clog2(BEATS),
    localparam int ADDR_W  = $clog2(DEPTH)
) (
    input logic clk,
    input logic rst_n,
    input logic flush,

    // block settings, held while the block streams
    input logic [  ADDR_W-1:0] base,
    input logic                first,
    input logic                last,
    input logic [AMOUNT_W-1:0] power_shift,
    input logic [AMOUNT_W-1:0] acc_shift,

    // registered lane beat
    input logic                      in_valid,
    input logic        [INDEX_W-1:0] in_index,
    input logic signed [ DATA_W-1:0] in_re,
    input logic signed [ DATA_W-1:0] in_im,

    // final values of a last block
    output logic               out_valid,
    output logic [INDEX_W-1:0] out_index,
    output logic [  ACC_W-1:0] out_value,
    output logic               saturated,
    output logic               busy
);

  localparam int SQUARE_W = 2 * DATA_W;
  localparam int STAGES = 6;

  // ---------------------------------------------------------------------------
  // Control pipeline
  // ---------------------------------------------------------------------------
  // Stage 1 and 2 multiply, 3 sums, 4 and 5 align (the RAM is read in stage 2
  // so that its word arrives in stage 3), 6 adds and writes back.
  logic [   STAGES:1] valid;
  logic [ ADDR_W-1:0] address[1:STAGES];
  logic [INDEX_W-1:0] index  [1:STAGES];

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      valid <= '0;
    end else begin
      valid <= {valid[STAGES-1:1], in_valid};
    end
  end

  logic [ADDR_W-1:0] index_wide;

  if (ADDR_W > INDEX_W) begin : gen_index_wide
    assign index_wide = {{(ADDR_W - INDEX_W) {1'b0}}, in_index};
  end else begin : gen_index_same
    assign index_wide = in_index;
  end

  always_ff @(posedge clk) begin
    address[1] <= base + index_wide;
    index[1]   <= in_index;
    for (int stage = 2; stage <= STAGES; stage++) begin
      address[stage] <= address[stage-1];
      index[stage]   <= index[stage-1];
    end
  end

  assign busy = |valid;

  // ---------------------------------------------------------------------------
  // Power
  // ---------------------------------------------------------------------------
  logic signed [SQUARE_W-1:0] re_square;
  logic signed [SQUARE_W-1:0] im_square;
  logic        [SQUARE_W-1:0] power;

  aq_detect_mult #(
      .A_W(DATA_W),
      .B_W(DATA_W)
  ) u_re_square (
      .clk    (clk),
      .a      (in_re),
      .b      (in_re),
      .product(re_square)
  );

  aq_detect_mult #(
      .A_W(DATA_W),
      .B_W(DATA_W)
  ) u_im_square (
      .clk    (clk),
      .a      (in_im),
      .b      (in_im),
      .product(im_square)
  );

  // Squares are below 2^(2 DATA_W - 2), so the sum needs no sign bit
  always_ff @(posedge clk) begin
    power <= unsigned'(re_square) + unsigned'(im_square);
  end

  // ---------------------------------------------------------------------------
  // Accumulator bank
  // ---------------------------------------------------------------------------
  logic             read_enable;
  logic [ACC_W-1:0] stored;
  logic             write_enable;
  logic [ACC_W-1:0] total;

  assign read_enable  = valid[2] && !first;
  assign write_enable = valid[6] && !last;

  aq_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(ACC_W)
  ) u_bank (
      .clk    (clk),
      .wr_en  (write_enable),
      .wr_addr(address[6]),
      .wr_data(total),
      .rd_en  (read_enable),
      .rd_addr(address[2]),
      .rd_data(stored)
  );

  // ---------------------------------------------------------------------------
  // Exponent alignment
  // ---------------------------------------------------------------------------
  logic [ACC_W-1:0] power_aligned;
  logic [ACC_W-1:0] stored_aligned;

  aq_detect_rshift #(
      .IN_W    (SQUARE_W),
      .OUT_W   (ACC_W),
      .AMOUNT_W(AMOUNT_W)
  ) u_power_align (
      .clk    (clk),
      .value  (power),
      .amount (power_shift),
      .rounded(power_aligned)
  );

  aq_detect_rshift #(
      .IN_W    (ACC_W),
      .OUT_W   (ACC_W),
      .AMOUNT_W(AMOUNT_W)
  ) u_stored_align (
      .clk    (clk),
      .value  (stored),
      .amount (acc_shift),
      .rounded(stored_aligned)
  );

  // ---------------------------------------------------------------------------
  // Add and saturate
  // ---------------------------------------------------------------------------
  logic [ACC_W:0] sum;
  logic           overflow;

  assign sum = first ? (ACC_W + 1)'(power_aligned) :
      (ACC_W + 1)'(stored_aligned) + (ACC_W + 1)'(power_aligned);
  assign overflow = sum[ACC_W];

  always_ff @(posedge clk) begin
    total <= overflow ? {ACC_W{1'b1}} : sum[ACC_W-1:0];
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      saturated <= 1'b0;
    end else begin
      saturated <= valid[5] && overflow;
    end
  end

  // ---------------------------------------------------------------------------
  // Final values
  // ---------------------------------------------------------------------------
  assign out_valid = valid[6] && last;
  assign out_index = index[6];
  assign out_value = total;

endmodule
