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
    .record_beam_field (table_beam),
    .record_peak_seq   (emit_slot.peak_seq),
    .record_peak_trial (16'(emit_slot.peak_trial)),
    .record_room       (record_room),
    .offer_room        (offer_room),
    .record_count      (record_count),
    .offer_count       (offer_count),
    .flush_done        (state == STATE_FINISH && flush),
    .table_beam        (table_beam),
    .log_push          (log_push),
    .log_room_now      (log_room_now),
    .block_done        (offer.block_done)
);
