// =============================================================================
// pmt_nrm_bind.sv : binds the normalization checkers
// =============================================================================

bind pmt_nrm pmt_nrm_checker u_checker (
    .clk             (clk),
    .reset           (reset),
    .slot_valid      (slot.valid),
    .slot_ready      (slot.ready),
    .slot_token      (slot.token),
    .read_valid      (slot.read_valid),
    .read_data_valid (slot.read_data_valid),
    .response_room   (u_fetch.u_response_fifo.in_ready),
    .emit_push       (u_emit.beat_valid),
    .emit_room       (u_emit.u_out_fifo.in_ready),
    .free_valid      (slot.free_valid),
    .spectrum_valid  (spectrum.valid),
    .spectrum_ready  (spectrum.ready),
    .spectrum_last   (spectrum.last),
    .spectrum_invalid(spectrum.invalid),
    .spectrum_data   (spectrum.data),
    .fetching        (state == STATE_FETCH),
    .sweeping        (sweep_write),
    .pipeline_write  (u_stats.s6_write)
);

bind pmt_nrm_stats pmt_nrm_stats_checker #(
    .ADDR_W(STATS_ADDR_W)
) u_checker (
    .clk            (clk),
    .reset          (reset),
    .read_enable    (read_enable),
    .read_address   (read_address),
    .pending_read   (stage_read),
    .pending_address(stage_address)
);
