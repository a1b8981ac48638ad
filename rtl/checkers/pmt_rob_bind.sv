// =============================================================================
// pmt_rob_bind.sv : binds the reorder window checker
// =============================================================================

bind pmt_rob pmt_rob_checker u_rob_checker (
    .clk               (clk),
    .reset             (reset),
    .pkt_start         (pkt.start),
    .pkt_word_valid    (pkt.word_valid),
    .pkt_done          (pkt.done),
    .slot_valid        (slot.valid),
    .slot_ready        (slot.ready),
    .slot_token        (slot.token),
    .queue_push        (queue_push),
    .queue_full        (queue_count == COUNT_W'(unsigned'(POOL_BUFFERS))),
    .free_list_overfull(free_count > COUNT_W'(unsigned'(POOL_BUFFERS))),
    .log_overfull      (log_fill > 3'd4),
    .place_valid       (u_window.place_valid),
    .finish            (u_window.finish),
    .decide_place      (u_window.decided == u_window.DECIDE_PLACE),
    .place_now         (u_window.place_now),
    .base_settled      (u_window.base_settled),
    .good_packet       (u_window.good_packet),
    .queue_valid       (queue_valid),
    .tag_valid         (tag_valid),
    .pool_rebuild      (pool_rebuild),
    .buffers_outside   (queue_count != '0 || at_consumer != '0),
    .window_has_buffer (u_window.has_buffer)
);
