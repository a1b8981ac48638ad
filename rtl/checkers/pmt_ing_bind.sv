// =============================================================================
// pmt_ing_bind.sv : binds the ingest checkers
// =============================================================================

bind pmt_ing pmt_ing_checker u_checker (
    .mac_clk       (mac_clk),
    .mac_reset     (mac_reset),
    .tvalid        (s_axis_mac_tvalid),
    .tready        (s_axis_mac_tready),
    .tdata         (s_axis_mac_tdata),
    .tlast         (s_axis_mac_tlast),
    .write_in_reset(write_in_reset),
    .clk           (clk),
    .reset         (reset),
    .start         (pkt.start),
    .word_valid    (pkt.word_valid),
    .done          (pkt.done),
    .good          (pkt.good),
    .count_valid   (count.valid),
    .count_counter (count.counter),
    .move          (u_report.move),
    .move_pending  (u_report.move_pending)
);

bind pmt_ing_parser pmt_ing_parser_checker u_checker (
    .clk          (clk),
    .reset        (reset),
    .word_valid   (word_valid),
    .word_start   (word_start),
    .in_frame     (in_frame),
    .abort        (abort),
    .decide       (decide),
    .payload_valid(payload_valid),
    .done_pending (done_pending),
    .abort_done   (abort_done)
);
