// =============================================================================
// aq_host_record.sv  Result ring writer with halt and resume
// =============================================================================

module aq_host_record
  import aq_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // ring
    input  logic [  AXI_ADDR_W-1:0] res_base,
    input  logic [RING_INDEX_W-1:0] res_size,
    input  logic [RING_INDEX_W-1:0] res_cons,
    output logic [RING_INDEX_W-1:0] res_prod,
    input  logic                    resume,
    output logic                    halted,
    output logic                    busy,

    // events
    output logic record_event,
    output logic error_event,
    output logic zero_power_event,

    // AXI4 write channels
    output logic                  m_axi_awvalid,
    input  logic                  m_axi_awready,
    output logic [AXI_ADDR_W-1:0] m_axi_awaddr,
    output logic [           7:0] m_axi_awlen,
    output logic                  m_axi_wvalid,
    input  logic                  m_axi_wready,
    output logic [AXI_DATA_W-1:0] m_axi_wdata,
    output logic                  m_axi_wlast,
    input  logic                  m_axi_bvalid,
    output logic                  m_axi_bready,
    input  logic [           1:0] m_axi_bresp,

    // records
    input  logic                                    rec_valid,
    output logic                                    rec_ready,
    input  logic [RECORD_WORDS-1:0][AXI_DATA_W-1:0] rec_data
);

  localparam int ZERO_POWER_BIT = 8 + FLAG_ZERO_POWER;

  typedef enum logic [2:0] {
    RECORD_IDLE,
    RECORD_WAIT_SPACE,
    RECORD_WRITE,
    RECORD_RESPONSE,
    RECORD_HALTED
  } record_state_e;

  record_state_e                                    state;
  logic          [RECORD_WORDS-1:0][AXI_DATA_W-1:0] record;
  logic          [             1:0]                 beat;
  logic                                             address_done;
  logic                                             data_done;
  logic          [RING_INDEX_W-1:0]                 prod_next;
  logic                                             ring_full;

  assign prod_next    = (res_prod + 1'b1 == res_size) ? '0 : res_prod + 1'b1;
  assign ring_full    = prod_next == res_cons;

  assign rec_ready    = state == RECORD_IDLE;
  assign halted       = state == RECORD_HALTED;
  assign busy         = state != RECORD_IDLE;
  assign m_axi_awlen  = 8'(RECORD_WORDS - 1);
  assign m_axi_wdata  = record[beat];
  assign m_axi_wlast  = beat == 2'(RECORD_WORDS - 1);
  assign m_axi_bready = state == RECORD_RESPONSE;

  // ---------------------------------------------------------------------------
  // Record sequence
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state            <= RECORD_IDLE;
      record           <= '0;
      beat             <= '0;
      address_done     <= 1'b0;
      data_done        <= 1'b0;
      res_prod         <= '0;
      m_axi_awvalid    <= 1'b0;
      m_axi_awaddr     <= '0;
      m_axi_wvalid     <= 1'b0;
      record_event     <= 1'b0;
      error_event      <= 1'b0;
      zero_power_event <= 1'b0;
    end else begin
      record_event     <= 1'b0;
      error_event      <= 1'b0;
      zero_power_event <= 1'b0;

      case (state)
        RECORD_IDLE: begin
          if (rec_valid) begin
            record <= rec_data;
            state  <= RECORD_WAIT_SPACE;
          end
        end

        RECORD_WAIT_SPACE: begin
          if (!ring_full) begin
            m_axi_awvalid <= 1'b1;
            m_axi_awaddr  <= res_base + AXI_ADDR_W'({res_prod, 5'b0});
            m_axi_wvalid  <= 1'b1;
            beat          <= '0;
            address_done  <= 1'b0;
            data_done     <= 1'b0;
            state         <= RECORD_WRITE;
          end
        end

        RECORD_WRITE: begin
          if (m_axi_awvalid && m_axi_awready) begin
            m_axi_awvalid <= 1'b0;
            address_done  <= 1'b1;
          end
          if (m_axi_wvalid && m_axi_wready) begin
            beat <= beat + 1'b1;
            if (m_axi_wlast) begin
              m_axi_wvalid <= 1'b0;
              data_done    <= 1'b1;
            end
          end
          if ((address_done || (m_axi_awvalid && m_axi_awready)) &&
              (data_done || (m_axi_wvalid && m_axi_wready && m_axi_wlast))) begin
            state <= RECORD_RESPONSE;
          end
        end

        RECORD_RESPONSE: begin
          if (m_axi_bvalid) begin
            if (m_axi_bresp == 2'b00) begin
              res_prod         <= prod_next;
              record_event     <= 1'b1;
              zero_power_event <= record[0][ZERO_POWER_BIT];
              state            <= RECORD_IDLE;
            end else begin
              error_event <= 1'b1;
              state       <= RECORD_HALTED;
            end
          end
        end

        RECORD_HALTED: begin
          if (resume) state <= RECORD_WAIT_SPACE;
        end

        default: state <= RECORD_IDLE;
      endcase
    end
  end

endmodule
