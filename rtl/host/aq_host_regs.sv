// =============================================================================
// aq_host_regs.sv  AXI4-Lite register file and interrupt
// =============================================================================

module aq_host_regs
  import aq_pkg::*;
#(
    parameter bit WIDEBAND = 1'b0
) (
    input logic clk,
    input logic rst_n,

    // AXI4-Lite subordinate
    input  logic                   s_axil_awvalid,
    output logic                   s_axil_awready,
    input  logic [AXIL_ADDR_W-1:0] s_axil_awaddr,
    input  logic                   s_axil_wvalid,
    output logic                   s_axil_wready,
    input  logic [AXIL_DATA_W-1:0] s_axil_wdata,
    output logic                   s_axil_bvalid,
    input  logic                   s_axil_bready,
    output logic [            1:0] s_axil_bresp,
    input  logic                   s_axil_arvalid,
    output logic                   s_axil_arready,
    input  logic [AXIL_ADDR_W-1:0] s_axil_araddr,
    output logic                   s_axil_rvalid,
    input  logic                   s_axil_rready,
    output logic [AXIL_DATA_W-1:0] s_axil_rdata,
    output logic [            1:0] s_axil_rresp,

    // control outputs
    output logic                    enable,
    output logic                    resume,
    output logic [  AXI_ADDR_W-1:0] desc_base,
    output logic [RING_INDEX_W-1:0] desc_size,
    output logic [RING_INDEX_W-1:0] desc_prod,
    output logic [  AXI_ADDR_W-1:0] res_base,
    output logic [RING_INDEX_W-1:0] res_size,
    output logic [RING_INDEX_W-1:0] res_cons,
    output logic                    abort_request,

    // engine state
    input logic                    engine_busy,
    input logic                    halted,
    input logic [RING_INDEX_W-1:0] desc_cons,
    input logic [RING_INDEX_W-1:0] res_prod,
    input logic [       SEQ_W-1:0] current_seq,
    input logic                    abort_taken,
    input logic                    abort_dropped,
    input logic [       SEQ_W-1:0] abort_seq,

    // events
    input logic [IRQ_BITS-1:0] events,

    // capture
    aq_capture_ctl_if.host cap,

    output logic irq
);

  // ---------------------------------------------------------------------------
  // Register offsets
  // ---------------------------------------------------------------------------
  localparam logic [AXIL_ADDR_W-1:0] REG_ID = 12'h000;
  localparam logic [AXIL_ADDR_W-1:0] REG_BUILD = 12'h004;
  localparam logic [AXIL_ADDR_W-1:0] REG_CTRL = 12'h008;
  localparam logic [AXIL_ADDR_W-1:0] REG_STATUS = 12'h00C;
  localparam logic [AXIL_ADDR_W-1:0] REG_IRQ_STATUS = 12'h010;
  localparam logic [AXIL_ADDR_W-1:0] REG_IRQ_ENABLE = 12'h014;
  localparam logic [AXIL_ADDR_W-1:0] REG_DESC_BASE = 12'h020;
  localparam logic [AXIL_ADDR_W-1:0] REG_DESC_SIZE = 12'h024;
  localparam logic [AXIL_ADDR_W-1:0] REG_DESC_PROD = 12'h028;
  localparam logic [AXIL_ADDR_W-1:0] REG_DESC_CONS = 12'h02C;
  localparam logic [AXIL_ADDR_W-1:0] REG_RES_BASE = 12'h030;
  localparam logic [AXIL_ADDR_W-1:0] REG_RES_SIZE = 12'h034;
  localparam logic [AXIL_ADDR_W-1:0] REG_RES_CONS = 12'h038;
  localparam logic [AXIL_ADDR_W-1:0] REG_RES_PROD = 12'h03C;
  localparam logic [AXIL_ADDR_W-1:0] REG_CAP_CTRL = 12'h040;
  localparam logic [AXIL_ADDR_W-1:0] REG_CAP_BLOCKS = 12'h044;
  localparam logic [AXIL_ADDR_W-1:0] REG_NEWEST_EPOCH = 12'h048;
  localparam logic [AXIL_ADDR_W-1:0] REG_OLDEST_EPOCH = 12'h04C;
  localparam logic [AXIL_ADDR_W-1:0] REG_ABORT = 12'h050;
  localparam logic [AXIL_ADDR_W-1:0] REG_ABORT_SEQ = 12'h054;
  localparam logic [AXIL_ADDR_W-1:0] REG_JOB_SEQ = 12'h058;

  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;

  localparam logic [AXIL_DATA_W-1:0] ID_VALUE = 32'h4151_0100;
  localparam int ALIGN_BITS = 5;

  // ---------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------
  logic                             active;
  logic          [    IRQ_BITS-1:0] irq_status;
  logic          [    IRQ_BITS-1:0] irq_enable;
  capture_mode_e                    cap_mode;
  logic          [CAP_BLOCKS_W-1:0] cap_blocks;
  logic          [       SEQ_W-1:0] abort_seq_reg;
  logic                             abort_wait;

  logic                             write_fire;
  logic                             start_refused;
  logic                             read_fire;
  logic          [ AXIL_ADDR_W-1:0] write_addr;
  logic          [ AXIL_ADDR_W-1:0] read_addr;
  logic                             ring_config_open;
  logic                             write_known;
  logic                             read_known;
  logic          [ AXIL_DATA_W-1:0] read_value;
  logic          [ AXIL_DATA_W-1:0] build_value;
  logic          [    IRQ_BITS-1:0] irq_clear;

  // Ports open one cycle after reset so that nothing is taken during it
  always_ff @(posedge clk) begin
    if (!rst_n) active <= 1'b0;
    else active <= 1'b1;
  end

  // ---------------------------------------------------------------------------
  // Handshakes
  // ---------------------------------------------------------------------------
  // A write needs AW and W together. A read waits for a write of the same
  // clock, so the read returns the written value.
  //
  // An ABORT write is answered only when the sequencer has taken or dropped
  // the abort, and no other access is accepted in between, so that a read of
  // ABORT_SEQ or IRQ_STATUS after the response sees the outcome.
  //
  // A capture START is ignored with SLVERR while the clk side of the sample
  // FIFO is in reset, because after rst_n the packer would open the stream
  // late. The refusal gates registers only, so no address decode reaches the
  // ready outputs and the port never waits on the front end.
  assign write_fire = active && s_axil_awvalid && s_axil_wvalid && !s_axil_bvalid && !abort_wait;
  assign read_fire = active && s_axil_arvalid && !s_axil_rvalid && !write_fire && !abort_wait;
  assign start_refused = write_addr == REG_CAP_CTRL && s_axil_wdata[4] &&
      s_axil_wdata[1:0] != CAP_STOP && !cap.start_ready;
  assign s_axil_awready = write_fire;
  assign s_axil_wready = write_fire;
  assign s_axil_arready = read_fire;

  // Registers are whole words, so the byte lanes of the address are dropped
  assign write_addr = {s_axil_awaddr[AXIL_ADDR_W-1:2], 2'b00};
  assign read_addr = {s_axil_araddr[AXIL_ADDR_W-1:2], 2'b00};

  logic unused_byte_address;
  assign unused_byte_address = ^{s_axil_awaddr[1:0], s_axil_araddr[1:0]};

  assign ring_config_open = !enable && !engine_busy;

  // ---------------------------------------------------------------------------
  // Address decode
  // ---------------------------------------------------------------------------
  function automatic logic known_offset(input logic [AXIL_ADDR_W-1:0] addr);
    case (addr)
      REG_ID, REG_BUILD, REG_CTRL, REG_STATUS, REG_IRQ_STATUS, REG_IRQ_ENABLE,
      REG_DESC_BASE, REG_DESC_SIZE, REG_DESC_PROD, REG_DESC_CONS,
      REG_RES_BASE, REG_RES_SIZE, REG_RES_CONS, REG_RES_PROD,
      REG_CAP_CTRL, REG_CAP_BLOCKS, REG_NEWEST_EPOCH, REG_OLDEST_EPOCH,
      REG_ABORT, REG_ABORT_SEQ, REG_JOB_SEQ:
      return 1'b1;
      default: return 1'b0;
    endcase
  endfunction

  assign write_known = known_offset(write_addr);
  assign read_known = known_offset(read_addr);

  // ---------------------------------------------------------------------------
  // Writes
  // ---------------------------------------------------------------------------
  assign irq_clear = (write_fire && write_addr == REG_IRQ_STATUS) ? s_axil_wdata[IRQ_BITS-1:0] : '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      enable        <= 1'b0;
      resume        <= 1'b0;
      irq_enable    <= '0;
      desc_base     <= '0;
      desc_size     <= '0;
      desc_prod     <= '0;
      res_base      <= '0;
      res_size      <= '0;
      res_cons      <= '0;
      cap_mode      <= CAP_STOP;
      cap_blocks    <= '0;
      abort_request <= 1'b0;
      cap.start     <= 1'b0;
      cap.stop      <= 1'b0;
    end else begin
      resume        <= 1'b0;
      abort_request <= 1'b0;
      cap.start     <= 1'b0;
      cap.stop      <= 1'b0;
      if (write_fire) begin
        case (write_addr)
          REG_CTRL: begin
            enable <= s_axil_wdata[0];
            resume <= s_axil_wdata[1];
          end
          REG_IRQ_ENABLE: irq_enable <= s_axil_wdata[IRQ_BITS-1:0];
          REG_DESC_BASE: begin
            if (ring_config_open) desc_base <= {s_axil_wdata[AXI_ADDR_W-1:ALIGN_BITS], 5'b0};
          end
          REG_DESC_SIZE: begin
            if (ring_config_open) desc_size <= s_axil_wdata[RING_INDEX_W-1:0];
          end
          REG_DESC_PROD: desc_prod <= s_axil_wdata[RING_INDEX_W-1:0];
          REG_RES_BASE: begin
            if (ring_config_open) res_base <= {s_axil_wdata[AXI_ADDR_W-1:ALIGN_BITS], 5'b0};
          end
          REG_RES_SIZE: begin
            if (ring_config_open) res_size <= s_axil_wdata[RING_INDEX_W-1:0];
          end
          REG_RES_CONS: res_cons <= s_axil_wdata[RING_INDEX_W-1:0];
          REG_CAP_CTRL: begin
            if (!start_refused) begin
              cap_mode  <= capture_mode_e'(s_axil_wdata[1:0]);
              cap.start <= s_axil_wdata[4] && (s_axil_wdata[1:0] != CAP_STOP);
              cap.stop  <= (s_axil_wdata[1:0] == CAP_STOP);
            end
          end
          REG_CAP_BLOCKS: cap_blocks <= s_axil_wdata[CAP_BLOCKS_W-1:0];
          REG_ABORT: abort_request <= 1'b1;
          default: ;
        endcase
      end
    end
  end

  assign cap.mode            = cap_mode;
  assign cap.one_shot_blocks = cap_blocks;

  // ---------------------------------------------------------------------------
  // Events and interrupt
  // ---------------------------------------------------------------------------
  // A new event wins over a clear of the same bit
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      irq_status <= '0;
      irq        <= 1'b0;
    end else begin
      irq_status <= (irq_status & ~irq_clear) | events;
      irq        <= |(((irq_status & ~irq_clear) | events) & irq_enable);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) abort_seq_reg <= '0;
    else if (abort_taken) abort_seq_reg <= abort_seq;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) abort_wait <= 1'b0;
    else if (write_fire && write_addr == REG_ABORT) abort_wait <= 1'b1;
    else if (abort_taken || abort_dropped) abort_wait <= 1'b0;
  end

  // ---------------------------------------------------------------------------
  // Reads
  // ---------------------------------------------------------------------------
  assign build_value = {
    8'(acc_cells_of(WIDEBAND)), 8'(slots_of(WIDEBAND)), 8'(max_blocks_of(WIDEBAND)), 7'd0, WIDEBAND
  };

  always_comb begin
    read_value = '0;
    case (read_addr)
      REG_ID:           read_value = ID_VALUE;
      REG_BUILD:        read_value = build_value;
      REG_CTRL:         read_value = {31'd0, enable};
      REG_STATUS:       read_value = {28'd0, cap.epoch_valid, cap.running, halted, engine_busy};
      REG_IRQ_STATUS:   read_value = AXIL_DATA_W'(irq_status);
      REG_IRQ_ENABLE:   read_value = AXIL_DATA_W'(irq_enable);
      REG_DESC_BASE:    read_value = desc_base;
      REG_DESC_SIZE:    read_value = AXIL_DATA_W'(desc_size);
      REG_DESC_PROD:    read_value = AXIL_DATA_W'(desc_prod);
      REG_DESC_CONS:    read_value = AXIL_DATA_W'(desc_cons);
      REG_RES_BASE:     read_value = res_base;
      REG_RES_SIZE:     read_value = AXIL_DATA_W'(res_size);
      REG_RES_CONS:     read_value = AXIL_DATA_W'(res_cons);
      REG_RES_PROD:     read_value = AXIL_DATA_W'(res_prod);
      REG_CAP_CTRL:     read_value = AXIL_DATA_W'(cap_mode);
      REG_CAP_BLOCKS:   read_value = AXIL_DATA_W'(cap_blocks);
      REG_NEWEST_EPOCH: read_value = cap.newest_epoch;
      REG_OLDEST_EPOCH: read_value = cap.oldest_epoch;
      REG_ABORT_SEQ:    read_value = abort_seq_reg;
      REG_JOB_SEQ:      read_value = current_seq;
      default:          read_value = '0;
    endcase
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s_axil_bvalid <= 1'b0;
      s_axil_bresp  <= RESP_OKAY;
      s_axil_rvalid <= 1'b0;
      s_axil_rresp  <= RESP_OKAY;
      s_axil_rdata  <= '0;
    end else begin
      if (write_fire && write_addr != REG_ABORT) begin
        s_axil_bvalid <= 1'b1;
        s_axil_bresp  <= (write_known && !start_refused) ? RESP_OKAY : RESP_SLVERR;
      end else if (abort_wait && (abort_taken || abort_dropped)) begin
        s_axil_bvalid <= 1'b1;
        s_axil_bresp  <= RESP_OKAY;
      end else if (s_axil_bready) begin
        s_axil_bvalid <= 1'b0;
      end

      if (read_fire) begin
        s_axil_rvalid <= 1'b1;
        s_axil_rresp  <= read_known ? RESP_OKAY : RESP_SLVERR;
        s_axil_rdata  <= read_value;
      end else if (s_axil_rready) begin
        s_axil_rvalid <= 1'b0;
      end
    end
  end

endmodule
