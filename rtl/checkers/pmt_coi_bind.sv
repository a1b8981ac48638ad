// =============================================================================
// pmt_coi_bind.sv : binds the coincidence checker
// =============================================================================

bind pmt_coi pmt_coi_checker #(
    .HOLD_DEPTH       (HOLD_DEPTH),
    .COUNT_QUEUE_DEPTH(COUNT_QUEUE_DEPTH)
) u_checker (
    .clk               (clk),
    .reset             (reset),
    .clearing          (clearing),
    .record_valid      (record_in.valid),
    .record_ready      (record_in.ready),
    .record_beam       (record_in.record.beam[pmt_pkg::BEAM_W-1:0]),
    .record_peak_seq   (record_in.record.peak_seq),
    .record_peak_trial (record_in.record.peak_trial),
    .record_width_index(record_in.record.width_index),
    .record_snr        (record_in.record.snr),
    .record_triggered  (record_in.record.flags[pmt_pkg::RECORD_FLAG_TRIGGERED]),
    .offer_valid       (offer.offer_valid),
    .offer_ready       (offer.offer_ready),
    .offer             (offer.offer),
    .mark_valid        (offer.mark_valid),
    .block_done        (offer.block_done),
    .done_beam         (offer.done_beam),
    .group_room        (group_room),
    .pending_records   (pending_records),
    .hold_count        (hold_count),
    .hold_read         (hold_read),
    .issue_valid       (issue_valid),
    .prefetch_room     (prefetch_room),
    .count_push        (count_push),
    .count_queue_count (count_queue_count),
    .map_result_valid  (map_result_valid),
    .lookup_stage_valid(stage_valid[3]),
    .out_valid         (record_out.valid),
    .out_continuation  (record_out.record.flags[pmt_pkg::RECORD_FLAG_CONTINUATION]),
    .out_triggered     (record_out.record.flags[pmt_pkg::RECORD_FLAG_TRIGGERED]),
    .tvalid            (m_axis_trigger_tvalid),
    .tready            (m_axis_trigger_tready),
    .tdata             (m_axis_trigger_tdata),
    .tlast             (m_axis_trigger_tlast)
);
