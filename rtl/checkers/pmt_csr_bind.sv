// =============================================================================
// pmt_csr_bind.sv : binds the register block checkers
// =============================================================================

bind pmt_csr pmt_csr_checker u_checker (
    .clk           (clk),
    .reset         (reset),
    .s_axil_awready(s_axil_awready),
    .s_axil_wready (s_axil_wready),
    .s_axil_arready(s_axil_arready),
    .s_axil_bvalid (s_axil_bvalid),
    .s_axil_bready (s_axil_bready),
    .s_axil_bresp  (s_axil_bresp),
    .s_axil_rvalid (s_axil_rvalid),
    .s_axil_rready (s_axil_rready),
    .s_axil_rdata  (s_axil_rdata),
    .s_axil_rresp  (s_axil_rresp),
    .commit_pending(commit_pending),
    .commit_passed (commit_passed),
    .current_bank  (current_bank)
);

bind pmt_csr_counters pmt_csr_counter_checker #(
    .UNIT_PORTS       (UNIT_PORTS),
    .COUNTER_ID_W     (pmt_pkg::COUNTER_ID_W),
    .COUNTERS_PER_UNIT(pmt_csr_map_pkg::COUNTERS_PER_UNIT)
) u_checker (
    .clk          (clk),
    .reset        (reset),
    .count_valid  (count_valid),
    .count_counter(count_counter),
    .read_request (read_request),
    .read_done    (read_done),
    .read_waiting (read_waiting)
);

bind pmt_csr_commit pmt_csr_commit_checker #(
    .IN_FLIGHT_W(IN_FLIGHT_W)
) u_checker (
    .clk                (clk),
    .reset              (reset),
    .in_flight          (in_flight),
    .commit_pending     (commit_pending),
    .current_bank       (current_bank),
    .bank_locked        (bank_locked),
    .old_bank_drained   (old_bank_drained),
    .slot_valid         (slot_valid),
    .slot_bank          (slot_bank),
    .spectrum_done      (spectrum_done),
    .spectrum_done_beam (spectrum_done_beam),
    .spectrum_done_index(spectrum_done_index),
    .spectrum_done_bank (spectrum_done_bank),
    .block_start        (block_start),
    .open_bank          (open_bank),
    .block_retired      (block_retired),
    .retired_beam       (retired_beam),
    .retired_bank       (retired_bank)
);
