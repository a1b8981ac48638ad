// =============================================================================
// pmt_sb2_bind.sv : binds the stage-2 checker
// =============================================================================

bind pmt_sb2 pmt_sb2_checker u_checker (
    .clk          (clk),
    .reset        (reset),
    .req_valid    (window_read.req_valid),
    .req_ready    (window_read.req_ready),
    .req_first_seq(window_read.req_first_seq),
    .req_beats    (window_read.req_beats),
    .req_tag      (window_read.req_tag),
    .rsp_valid    (window_read.rsp_valid),
    .rsp_last     (window_read.rsp_last),
    .fine_valid   (fine.valid),
    .fine_ready   (fine.ready),
    .fine_value   (fine.value),
    .fine_last    (fine.last),
    .done_valid   (done.valid),
    .done_ready   (done.ready),
    .done_token   (done.token),
    .log_valid    (log.valid),
    .log_ready    (log.ready),
    .log_entry    (log.event_entry),
    .busy         (busy),
    .slot_free    (slot_free),
    .free_started (slot_started[free_slot])
);

bind pmt_sb2_sum pmt_ecc_ram_checker #(
    .DEPTH(4 * pmt_pkg::NUM_SUBBANDS)
) u_cache_checker (
    .clk          (clk),
    .reset        (reset),
    .write_enable (user_write),
    .write_address(user_write_address),
    .read_enable  (operate),
    .read_address (operation_address),
    .scrub_read   (scrub_read),
    .scrub_write  (scrub_write)
);
