// =============================================================================
// aq_top_chk.sv  Port, reset and abort cover points, exponent rule
// =============================================================================

module aq_top_chk
  import aq_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic fe_clk,
    input logic fe_rst_n,
    input logic fe_valid,

    // AXI4-Lite register port
    input logic s_axil_awvalid,
    input logic s_axil_awready,
    input logic s_axil_wvalid,
    input logic s_axil_wready,
    input logic s_axil_bvalid,
    input logic s_axil_bready,
    input logic s_axil_arvalid,
    input logic s_axil_arready,
    input logic s_axil_rvalid,
    input logic s_axil_rready,

    // AXI4 manager
    input logic       m_axi_awvalid,
    input logic       m_axi_awready,
    input logic       m_axi_wvalid,
    input logic       m_axi_wready,
    input logic       m_axi_bvalid,
    input logic       m_axi_bready,
    input logic [1:0] m_axi_bresp,
    input logic       m_axi_arvalid,
    input logic       m_axi_arready,
    input logic       m_axi_rvalid,
    input logic       m_axi_rready,
    input logic       m_axi_rlast,
    input logic [1:0] m_axi_rresp,

    // abort, transforms and detect
    input logic        abort_request,
    input logic        abort_dropped,
    input logic        xf_start,
    input logic        xf_done,
    input xform_kind_e source_kind,
    input logic        xf_exp_held,
    input logic        xf_data_nonzero,
    input logic        detect_job_start,
    input logic        detect_job_finish,
    input logic        record_valid,

    // unit states
    input logic                    job_busy,
    input logic                    pin_valid,
    input logic [  AXI_ADDR_W-1:0] m_axi_araddr,
    input logic [  AXI_ADDR_W-1:0] desc_base,
    input logic [RING_INDEX_W-1:0] desc_size,
    input logic [             1:0] queue_count,
    input logic                    capture_running,
    input logic                    capture_one_shot
);

  localparam logic [1:0] QUEUE_FULL = 2'd2;
  localparam logic [1:0] RESP_SLVERR = 2'b10;
  localparam logic [1:0] RESP_DECERR = 2'b11;

  // ---------------------------------------------------------------------------
  // Helper state
  // ---------------------------------------------------------------------------
  logic                         rst_n_before;
  logic                         fe_rst_n_before;
  logic                         fe_rst_n_seen;
  logic        [           2:0] reads_open;
  logic                         read_open;
  logic                         read_descriptor;
  logic                         reads_descriptor;
  logic        [AXI_ADDR_W-1:0] ring_offset;
  logic                         write_open;
  logic                         record_writing;
  logic                         in_flight;
  xform_kind_e                  flight_kind;
  logic                         search_started;
  logic                         job_result;
  logic                         job_waiting;
  logic                         fetch_chips;

  // Follow the reset inputs themselves, so these registers are never reset
  always_ff @(posedge clk) begin
    rst_n_before  <= rst_n;
    fe_rst_n_seen <= fe_rst_n;
  end

  always_ff @(posedge fe_clk) begin
    fe_rst_n_before <= fe_rst_n;
  end

  // Reads inside the descriptor ring are descriptor reads, all others chip
  // reads. The fetch never mixes the two among its open bursts.
  assign ring_offset     = m_axi_araddr - desc_base;
  assign read_descriptor = ring_offset < {desc_size, 5'b0};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reads_open       <= '0;
      reads_descriptor <= 1'b0;
      write_open       <= 1'b0;
      in_flight        <= 1'b0;
      flight_kind      <= XF_CODE;
      search_started   <= 1'b0;
      job_result       <= 1'b0;
    end else begin
      reads_open <= reads_open + 3'(m_axi_arvalid && m_axi_arready) -
          3'(m_axi_rvalid && m_axi_rready && m_axi_rlast);
      if (m_axi_arvalid && m_axi_arready) reads_descriptor <= read_descriptor;

      if (m_axi_bvalid && m_axi_bready) write_open <= 1'b0;
      else if (m_axi_awvalid || m_axi_wvalid) write_open <= 1'b1;

      if (xf_start) begin
        in_flight   <= 1'b1;
        flight_kind <= source_kind;
      end else if (xf_done) begin
        in_flight <= 1'b0;
      end

      if (detect_job_start) search_started <= 1'b1;
      else if (record_valid) search_started <= 1'b0;

      if (detect_job_finish) job_result <= 1'b1;
      else if (record_valid) job_result <= 1'b0;
    end
  end

  assign read_open = m_axi_arvalid || reads_open != '0;
  assign record_writing = m_axi_awvalid || m_axi_wvalid || write_open;
  assign job_waiting = job_busy && pin_valid && !search_started;
  assign fetch_chips      = (m_axi_arvalid && !read_descriptor) ||
      (reads_open != '0 && !reads_descriptor);

  // ---------------------------------------------------------------------------
  // Backpressure
  // ---------------------------------------------------------------------------
  cp_axi_ar_backpressure :
  cover property (@(posedge clk) disable iff (!rst_n) m_axi_arvalid && !m_axi_arready);

  cp_axi_aw_backpressure :
  cover property (@(posedge clk) disable iff (!rst_n) m_axi_awvalid && !m_axi_awready);

  cp_axi_w_backpressure :
  cover property (@(posedge clk) disable iff (!rst_n) m_axi_wvalid && !m_axi_wready);

  // The engine holds rready and bready high whenever a beat is due, so only
  // the subordinate can stall these two channels.
  cp_axi_r_backpressure :
  cover property (@(posedge clk) disable iff (!rst_n) m_axi_rvalid && !m_axi_rready);

  cp_axi_b_backpressure :
  cover property (@(posedge clk) disable iff (!rst_n) m_axi_bvalid && !m_axi_bready);

  cp_axi_r_stall :
  cover property (@(posedge clk) disable iff (!rst_n) m_axi_rready && !m_axi_rvalid);

  cp_axi_b_stall :
  cover property (@(posedge clk) disable iff (!rst_n) m_axi_bready && !m_axi_bvalid);

  cp_axil_aw_backpressure :
  cover property (@(posedge clk) disable iff (!rst_n) s_axil_awvalid && !s_axil_awready);

  cp_axil_w_backpressure :
  cover property (@(posedge clk) disable iff (!rst_n) s_axil_wvalid && !s_axil_wready);

  cp_axil_b_backpressure :
  cover property (@(posedge clk) disable iff (!rst_n) s_axil_bvalid && !s_axil_bready);

  cp_axil_ar_backpressure :
  cover property (@(posedge clk) disable iff (!rst_n) s_axil_arvalid && !s_axil_arready);

  cp_axil_r_backpressure :
  cover property (@(posedge clk) disable iff (!rst_n) s_axil_rvalid && !s_axil_rready);

  // ---------------------------------------------------------------------------
  // Error responses
  // ---------------------------------------------------------------------------
  logic read_beat;
  logic write_response;

  assign read_beat      = m_axi_rvalid && m_axi_rready;
  assign write_response = m_axi_bvalid && m_axi_bready;

  cp_host_descriptor_read_slverr :
  cover property (@(posedge clk) disable iff (!rst_n)
    read_beat && reads_descriptor && m_axi_rresp == RESP_SLVERR);

  cp_host_descriptor_read_decerr :
  cover property (@(posedge clk) disable iff (!rst_n)
    read_beat && reads_descriptor && m_axi_rresp == RESP_DECERR);

  cp_host_chip_read_slverr :
  cover property (@(posedge clk) disable iff (!rst_n)
    read_beat && !reads_descriptor && m_axi_rresp == RESP_SLVERR);

  cp_host_chip_read_decerr :
  cover property (@(posedge clk) disable iff (!rst_n)
    read_beat && !reads_descriptor && m_axi_rresp == RESP_DECERR);

  cp_host_record_write_slverr :
  cover property (@(posedge clk) disable iff (!rst_n) write_response && m_axi_bresp == RESP_SLVERR);

  cp_host_record_write_decerr :
  cover property (@(posedge clk) disable iff (!rst_n) write_response && m_axi_bresp == RESP_DECERR);

  // ---------------------------------------------------------------------------
  // Resets
  // ---------------------------------------------------------------------------
  cp_axil_request_first_cycle_after_reset :
  cover property (@(posedge clk)
    rst_n && !rst_n_before && (s_axil_awvalid || s_axil_wvalid || s_axil_arvalid));

  cp_fe_sample_first_cycle_after_fe_reset :
  cover property (@(posedge fe_clk) fe_rst_n && !fe_rst_n_before && fe_valid);

  // Registers still hold their values in the first clock of a reset
  cp_reset_in_read_burst :
  cover property (@(posedge clk) !rst_n && rst_n_before && fe_rst_n && read_open);

  cp_reset_in_write_burst :
  cover property (@(posedge clk) !rst_n && rst_n_before && fe_rst_n && write_open);

  cp_fe_reset_in_stop_with_job :
  cover property (@(posedge clk)
    rst_n && !fe_rst_n && fe_rst_n_seen && !capture_running && job_busy);

  cp_fe_reset_in_continuous_with_job :
  cover property (@(posedge clk)
    rst_n && !fe_rst_n && fe_rst_n_seen && capture_running && !capture_one_shot && job_busy);

  cp_fe_reset_in_one_shot_with_job :
  cover property (@(posedge clk)
    rst_n && !fe_rst_n && fe_rst_n_seen && capture_running && capture_one_shot && job_busy);

  // ---------------------------------------------------------------------------
  // Abort in each job phase
  // ---------------------------------------------------------------------------
  cp_seq_abort_in_descriptor_wait :
  cover property (@(posedge clk) disable iff (!rst_n) abort_request && !job_busy && !fetch_chips);

  cp_seq_abort_in_chip_fetch :
  cover property (@(posedge clk) disable iff (!rst_n) abort_request && !job_busy && fetch_chips);

  cp_seq_abort_in_block_wait :
  cover property (@(posedge clk) disable iff (!rst_n) abort_request && job_waiting);

  cp_seq_abort_in_code_transform :
  cover property (@(posedge clk) disable iff (!rst_n)
    abort_request && in_flight && flight_kind == XF_CODE);

  cp_seq_abort_in_refill :
  cover property (@(posedge clk) disable iff (!rst_n)
    abort_request && in_flight && flight_kind == XF_DATA);

  cp_seq_abort_in_correlation :
  cover property (@(posedge clk) disable iff (!rst_n)
    abort_request && in_flight && flight_kind == XF_CORR);

  cp_seq_abort_in_result :
  cover property (@(posedge clk) disable iff (!rst_n) abort_request && job_result);

  cp_seq_abort_in_record_write :
  cover property (@(posedge clk) disable iff (!rst_n) abort_request && record_writing);

  cp_seq_abort_with_job_queued :
  cover property (@(posedge clk) disable iff (!rst_n) abort_request && queue_count != '0);

  cp_seq_abort_dropped :
  cover property (@(posedge clk) disable iff (!rst_n) abort_dropped);

  cp_host_queue_full_with_job_running :
  cover property (@(posedge clk) disable iff (!rst_n) queue_count == QUEUE_FULL && job_busy);

  // ---------------------------------------------------------------------------
  // Block exponents
  // ---------------------------------------------------------------------------
  // The sources keep every transform with nonzero data far inside the
  // exponent range, so only an all-zero transform may be held at a bound.
  exponent_held_only_on_zero_data :
  assert property (@(posedge clk) disable iff (!rst_n) !(xf_exp_held && xf_data_nonzero));

endmodule

bind aq_top aq_top_chk u_top_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .fe_clk           (fe_clk),
    .fe_rst_n         (fe_rst_n),
    .fe_valid         (fe_valid),
    .s_axil_awvalid   (s_axil_awvalid),
    .s_axil_awready   (s_axil_awready),
    .s_axil_wvalid    (s_axil_wvalid),
    .s_axil_wready    (s_axil_wready),
    .s_axil_bvalid    (s_axil_bvalid),
    .s_axil_bready    (s_axil_bready),
    .s_axil_arvalid   (s_axil_arvalid),
    .s_axil_arready   (s_axil_arready),
    .s_axil_rvalid    (s_axil_rvalid),
    .s_axil_rready    (s_axil_rready),
    .m_axi_awvalid    (m_axi_awvalid),
    .m_axi_awready    (m_axi_awready),
    .m_axi_wvalid     (m_axi_wvalid),
    .m_axi_wready     (m_axi_wready),
    .m_axi_bvalid     (m_axi_bvalid),
    .m_axi_bready     (m_axi_bready),
    .m_axi_bresp      (m_axi_bresp),
    .m_axi_arvalid    (m_axi_arvalid),
    .m_axi_arready    (m_axi_arready),
    .m_axi_rvalid     (m_axi_rvalid),
    .m_axi_rready     (m_axi_rready),
    .m_axi_rlast      (m_axi_rlast),
    .m_axi_rresp      (m_axi_rresp),
    .abort_request    (record.abort_request),
    .abort_dropped    (record.abort_dropped),
    .xf_start         (xform_ctl.start),
    .xf_done          (xform_ctl.done),
    .source_kind      (source_kind),
    .xf_exp_held      (u_transform.u_sequencer.exp_held),
    .xf_data_nonzero  (u_transform.u_sequencer.data_nonzero),
    .detect_job_start (detect_ctl.job_start),
    .detect_job_finish(detect_ctl.job_finish),
    .record_valid     (record.valid),
    .job_busy         (record.busy),
    .pin_valid        (epoch.pin_valid),
    .m_axi_araddr     (m_axi_araddr),
    .desc_base        (u_host.u_fetch.desc_base),
    .desc_size        (u_host.u_fetch.desc_size),
    .queue_count      (u_host.u_fetch.queue_count),
    .capture_running  (u_capture.u_writer.running),
    .capture_one_shot (u_capture.u_writer.one_shot)
);
