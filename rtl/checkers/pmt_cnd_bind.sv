// =============================================================================
// pmt_cnd_bind.sv : binds the clustering checker
// =============================================================================

bind pmt_cnd pmt_cnd_checker #(
    .OUTPUT_DEPTH(OUTPUT_DEPTH)
) u_checker (
    .clk               (clk),
    .reset             (reset),
    .pop               (pop),
    .head_first        (head.first),
    .head_last         (head.last),
    .input_count       (input_count),
    .processing        (state == STATE_RUN || state == STATE_DRAIN),
    .event_valid       (event_valid),
    .event_opened      (event_opened),
    .event_continuation(event_continuation),
    .event_dropped     (event_dropped),
    .slot_lost         (slot_lost),
    .emit              (emit),
    .record_beam_field (record_entry.beam[pmt_pkg::BEAM_W-1:0]),
    .record_peak_seq   (record_entry.peak_seq),
    .record_peak_trial (record_entry.peak_trial),
    .record_room       (record_room),
    .offer_room        (offer_room),
    .record_count      (record_count),
    .offer_count       (offer_count),
    .flush_done        (state == STATE_FINISH && flush),
    .table_beam        (table_beam),
    .log_push          (log_push),
    .log_room_now      (log_room_now)
);
