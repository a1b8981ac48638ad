// =============================================================================
// pmt_dma_bind.sv : binds the host ring checker
// =============================================================================

bind pmt_dma pmt_dma_checker #(
    .OUTSTANDING_W(OUTSTANDING_W),
    .MAX_OUTSTANDING(MAX_OUTSTANDING),
    .RECORD_FIFO_DEPTH(RECORD_FIFO_DEPTH),
    .EVENT_QUEUE_DEPTH(EVENT_QUEUE_DEPTH),
    .LOG_QUEUE_DEPTH(LOG_QUEUE_DEPTH)
) u_checker (
    .clk              (clk),
    .reset            (reset),
    .record_valid     (record.valid),
    .record_ready     (record.ready),
    .record_credit    (record.credit),
    .awaddr           (m_axi_host_awaddr),
    .awlen            (m_axi_host_awlen),
    .awvalid          (m_axi_host_awvalid),
    .awready          (m_axi_host_awready),
    .wdata            (m_axi_host_wdata),
    .wlast            (m_axi_host_wlast),
    .wvalid           (m_axi_host_wvalid),
    .wready           (m_axi_host_wready),
    .bvalid           (m_axi_host_bvalid),
    .bready           (m_axi_host_bready),
    .outstanding_count(outstanding_count),
    .outstanding_valid(outstanding_valid),
    .record_count     (record_count),
    .queue_count      (queue_count),
    .log_queue_count  (log_queue_count),
    .log_push         (log_push),
    .log_queue_ready  (log_queue_ready),
    .ring_entries     (cfg_output.ring_entries),
    .ring_producer    (ring_producer),
    .issue_index      (issue_index)
);
