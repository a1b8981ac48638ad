// =============================================================================
// pmt_box_bind.sv : binds the boxcar checkers
// =============================================================================

bind pmt_box pmt_box_checker #(
    .OUTPUT_DEPTH (OUTPUT_DEPTH),
    .OUTSTANDING_W(OUTSTANDING_W)
) u_checker (
    .clk                   (clk),
    .reset                 (reset),
    .pop                   (pop),
    .head_beam             (head.beam),
    .head_trial            (head.trial),
    .head_sample           (head.sample),
    .head_first            (head.first),
    .head_last             (head.last),
    .input_count           (input_count),
    .best_valid            (best_valid),
    .output_room           (int'(output_count) < OUTPUT_DEPTH),
    .outstanding           (outstanding),
    .output_count          (output_count),
    .history_lost          (history_lost),
    .statistics_lost       (statistics_lost),
    .result_valid          (best_valid),
    .result_beam           (result_beam),
    .result_trial          (result_trial),
    .result_sample         (result_meta.sample),
    .statistics_write      (statistics_write),
    .statistics_write_beam (statistics_write_beam),
    .statistics_write_trial(statistics_write_trial)
);

bind pmt_box_report pmt_box_report_checker #(
    .COUNTERS(COUNTERS)
) u_checker (
    .clk            (clk),
    .reset          (reset),
    .history_lost   (history_lost),
    .statistics_lost(statistics_lost),
    .log_room_now   (log_room_now),
    .count_event    (count_event),
    .pending        (pending),
    .drain          (drain)
);

bind pmt_box_history pmt_box_history_checker #(
    .HISTORY_ADDR_W   (HISTORY_ADDR_W),
    .STATISTICS_ADDR_W(STATISTICS_ADDR_W)
) u_checker (
    .clk(clk),
    .reset(reset),
    .start(start),
    .busy(busy),
    .ready(ready),
    .release_trial(release_trial),
    .history_read(issuing && half_used),
    .history_read_address({request_beam, request_trial, read_half, ~read_index[2:0]}),
    .history_write(history_write),
    .history_write_address({
      history_write_beam, history_write_trial, history_write_half, history_write_word
    }),
    .statistics_read(issuing && read_index == '0 && request_age != 2'd0),
    .statistics_read_address({request_beam, request_trial}),
    .statistics_write(statistics_write),
    .statistics_write_address({statistics_write_beam, statistics_write_trial})
);

bind pmt_box_stats pmt_box_stats_checker u_checker (
    .clk           (clk),
    .reset         (reset),
    .update_ready  (u3_valid),
    .update_pending(update_pending),
    .event_valid   (event_valid),
    .trial_event   (trial_event),
    .hold_limit    (cfg_search[held_bank].detect.hold_limit),
    .held_mean     (held_mean),
    .held_variance (held_variance),
    .held_hold     (held_hold),
    .write         (write),
    .write_mean    (write_mean),
    .write_variance(write_variance),
    .write_hold    (write_hold)
);

bind pmt_box_output pmt_box_output_checker #(
    .OUTPUT_DEPTH(OUTPUT_DEPTH),
    .QUEUED_W    (QUEUED_W)
) u_checker (
    .clk         (clk),
    .reset       (reset),
    .unread      (unread),
    .queued      (queued),
    .read_fresh  (read_fresh),
    .skid_valid  (skid_valid),
    .output_valid(output_valid),
    .output_load (output_load),
    .output_pop  (output_pop)
);

bind pmt_box_window pmt_box_window_checker u_checker (
    .clk         (clk),
    .reset       (reset),
    .word_start  (word_start),
    .stream_ready(stream_ready),
    .fresh       (fresh),
    .fresh_newer (fresh_newer),
    .next_valid  (next_valid)
);
