// =============================================================================
// pmt_mem_bind.sv : binds the checker into the ring manager
// =============================================================================

bind pmt_mem pmt_mem_checker u_checker (
    .clk(clk),
    .reset(reset),
    .awid(m_axi_dram_awid),
    .awaddr(m_axi_dram_awaddr),
    .awlen(m_axi_dram_awlen),
    .awsize(m_axi_dram_awsize),
    .awburst(m_axi_dram_awburst),
    .awvalid(m_axi_dram_awvalid),
    .awready(m_axi_dram_awready),
    .wdata(m_axi_dram_wdata),
    .wlast(m_axi_dram_wlast),
    .wvalid(m_axi_dram_wvalid),
    .wready(m_axi_dram_wready),
    .arid(m_axi_dram_arid),
    .araddr(m_axi_dram_araddr),
    .arlen(m_axi_dram_arlen),
    .arsize(m_axi_dram_arsize),
    .arburst(m_axi_dram_arburst),
    .arvalid(m_axi_dram_arvalid),
    .arready(m_axi_dram_arready),
    .rid(m_axi_dram_rid),
    .rlast(m_axi_dram_rlast),
    .rvalid(m_axi_dram_rvalid),
    .rready(m_axi_dram_rready),
    .fatal_error(fatal_error),
    .input_request(burst_valid[0]),
    .series_request(burst_valid[1]),
    .input_grant(burst_grant[0]),
    .input_quarantined(input_quarantined),
    .series_grant(burst_grant[1]),
    .series_quarantined(series_quarantined),
    .tile_issue(tile_ar_take),
    .tile_quarantined(tile_quarantined),
    .window_issue(window_ar_take),
    .window_quarantined(window_quarantined),
    .tile_read(tile_entry_valid && tile_entry_ready && tile_entry_kind == pmt_mem_pkg::KIND_DRAM),
    .tile_beam(tile_entry_beam),
    .tile_block(tile_entry_block),
    .tile_slot(tile_entry_slot),
    .window_read  (window_entry_valid && window_entry_ready &&
                   window_entry_kind == pmt_mem_pkg::KIND_DRAM),
    .window_beam(window_entry_beam),
    .window_block(window_entry_block),
    .window_slot(window_entry_slot),
    .max_delay(max_delay),
    .input_started(input_started),
    .input_block(input_block),
    .input_slot(input_slot),
    .grant1_active(grant1_active),
    .grant1_block(grant1_block),
    .series_slot(series_slot),
    .grant2_active(grant2_active),
    .grant2_block(grant2_block)
);

// FIFOs whose in_ready is left open rely on their producer's own room check
bind pmt_mem_id_timer pmt_mem_push_checker #(
    .DEPTH  (4),
    .COUNT_W(3)
) u_event_push_checker (
    .clk  (clk),
    .reset(reset),
    .push (push),
    .count(fifo_count)
);

bind pmt_mem_input_writer pmt_mem_push_checker #(
    .DEPTH  (pmt_mem_pkg::MAX_OUTSTANDING),
    .COUNT_W($clog2(pmt_mem_pkg::MAX_OUTSTANDING + 1))
) u_tracking_push_checker (
    .clk  (clk),
    .reset(reset),
    .push (track_push),
    .count(track_count)
);
