// =============================================================================
// pmt_coi_bind.sv : binds the coincidence checkers
// =============================================================================

bind pmt_coi pmt_coi_checker #(
    .COUNT_QUEUE_DEPTH(pmt_coi_pkg::COUNT_QUEUE_DEPTH),
    .CREDIT_W         (pmt_coi_pkg::CREDIT_W)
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
    .count_push        (count_push),
    .count_queue_count (count_queue_count),
    .count_room        (count_room),
    .chain_push        (chain_count_push),
    .chain_room        (chain_room),
    .log_push          (log_push && log_room),
    .log_room          (log_room),
    .record_in_credit  (record_in.credit),
    .credits           (credits),
    .record_sent       (record_sent),
    .credit_held       (credit_held),
    .queue_short       (queue_short),
    .wait_over         (wait_over),
    .tvalid            (m_axis_trigger_tvalid),
    .tready            (m_axis_trigger_tready),
    .tdata             (m_axis_trigger_tdata),
    .tlast             (m_axis_trigger_tlast)
);

bind pmt_coi_decide pmt_coi_decide_checker #(
    .HOLD_DEPTH (pmt_coi_pkg::HOLD_DEPTH),
    .GROUP_DEPTH(pmt_coi_pkg::GROUP_DEPTH)
) u_checker (
    .clk             (clk),
    .reset           (reset),
    .record_take     (record_take),
    .record_beam     (record.beam[pmt_pkg::BEAM_W-1:0]),
    .done_take       (done_take),
    .done_beam       (done_beam),
    .pending_records (pending_records),
    .group_room      (group_room),
    .group_count     (group_count),
    .head_valid      (head_valid),
    .head_damaged    (head_damaged),
    .group_pop       (group_pop),
    .forced          (head_reason == pmt_coi_pkg::REASON_FORCED),
    .hold_count      (hold_count),
    .hold_read       (hold_read),
    .issue_valid     (issue_valid),
    .prefetch_room   (prefetch_room),
    .prefetch_count  (prefetch_count),
    .lookup_count    (lookup_count),
    .queue_next_valid(u_group_queue.next_valid),
    .queue_returning (u_group_queue.returning)
);

bind pmt_coi_judge pmt_coi_judge_checker u_checker (
    .clk(clk),
    .reset(reset),
    .map_result_valid(map_result_valid),
    .lookup_stage_valid(stage_valid[3]),
    .judge_record(judge_record),
    .held_off(held_off),
    .held_off_direct   (holdoff_valid[judge_beam] &&
                        judge_item.record.peak_seq - holdoff_peak[judge_beam] <
                        32'(trigger_holdoff))
);

bind pmt_coi_chain pmt_coi_chain_checker #(
    .ENTRY_W($bits(entry_t))
) u_checker (
    .clk             (clk),
    .reset           (reset),
    .read_valid      (read_valid),
    .write_valid     (write_port.valid),
    .write_address   (write_port.address),
    .write_entry     (write_port.entry),
    .compare_address (compare_address),
    .compare_tag     (compare_chain[$bits(pmt_pkg::chain_t)-1:pmt_coi_pkg::CHAIN_INDEX_W]),
    .compare_peak    (compare_peak),
    .compare_snr     (compare_snr),
    .entry_error     (entry_error),
    .entry_available (entry_available),
    .entry_suppresses(entry_suppresses),
    .entry_snr       (entry_snr)
);
