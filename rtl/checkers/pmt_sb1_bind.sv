// =============================================================================
// pmt_sb1_bind.sv : binds the stage-1 checker
// =============================================================================

bind pmt_sb1 pmt_sb1_checker u_checker (
    .clk             (clk),
    .reset           (reset),
    .tile_req_valid  (tile_read.req_valid),
    .tile_req_ready  (tile_read.req_ready),
    .tile_req_seq    (tile_read.req_seq),
    .tile_rsp_valid  (tile_read.rsp_valid),
    .response_pending(u_fetch.response_pending),
    .series_valid    (series_write.valid),
    .series_ready    (series_write.ready),
    .series_data     (series_write.data),
    .series_last     (series_write.last),
    .done_valid      (done.valid),
    .done_ready      (done.ready),
    .done_token      (done.token),
    .log_valid       (log.valid),
    .log_ready       (log.ready),
    .log_entry       (log.event_entry),
    .writer_push     (push_valid),
    .writer_count    (writer_count),
    .use_count_0     (use_count[0]),
    .use_count_1     (use_count[1]),
    .done_taken      (done.valid && done.ready),
    .done_bank       (done.token.bank),
    .slot_release    (slot_release),
    .release_loaded  (slot_loaded[release_slot]),
    .writer_ready    (u_writer.push_ready),
    .descriptor_push (u_engine.push_valid),
    .descriptor_ready(u_engine.push_ready),
    .expect_push     (u_fetch.expect_push),
    .expect_ready    (u_fetch.expect_ready)
);

bind pmt_sb1_work pmt_ecc_ram_checker #(
    .DEPTH(DEPTH)
) u_checker (
    .clk          (clk),
    .reset        (reset),
    .write_enable (write_enable),
    .write_address(write_address),
    .read_enable  (|read_enable_a || |read_enable_b),
    .read_address (read_address_a),
    .scrub_read   (scrub_read),
    .scrub_write  (fix_write)
);

// Binds every instance, in pmt_sb1 and in pmt_sb2
bind pmt_sb_events pmt_sb_events_checker #(
    .COUNTERS(COUNTERS),
    .PER_BEAM(PER_BEAM)
) u_checker (
    .clk          (clk),
    .reset        (reset),
    .lost         (lost),
    .count_valid  (count.valid),
    .count_counter(count.counter),
    .count_beam   (count.beam)
);
