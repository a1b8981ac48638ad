// =============================================================================
// pmt_common_bind.sv : binds checkers into the shared wrappers
// =============================================================================

bind pmt_async_fifo pmt_async_fifo_checker #(
    .WIDTH     (WIDTH),
    .DEPTH_LOG2(DEPTH_LOG2)
) u_checker (
    .wr_clk     (wr_clk),
    .wr_reset   (wr_reset),
    .wr_valid   (wr_valid),
    .wr_ready   (wr_ready),
    .wr_data    (wr_data),
    .wr_in_reset(wr_in_reset),
    .rd_clk     (rd_clk),
    .rd_reset   (rd_reset),
    .rd_valid   (rd_valid),
    .rd_ready   (rd_ready),
    .rd_data    (rd_data),
    .rd_in_reset(rd_in_reset)
);

bind pmt_sync_fifo pmt_sync_fifo_checker #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_checker (
    .clk      (clk),
    .reset    (reset),
    .in_valid (in_valid),
    .in_ready (in_ready),
    .in_data  (in_data),
    .out_valid(out_valid),
    .out_ready(out_ready),
    .out_data (out_data),
    .count    (count)
);

bind pmt_ecc_ram pmt_ecc_ram_checker #(
    .DEPTH(DEPTH)
) u_checker (
    .clk          (clk),
    .reset        (reset),
    .write_enable (write_enable),
    .write_address(write_address),
    .read_enable  (read_enable),
    .read_address (read_address),
    .scrub_read   (scrub_read),
    .scrub_write  (scrub_write)
);

bind pmt_ecc_ram pmt_secded_checker #(
    .DATA_W(DATA_W)
) u_secded_checker (
    .clk         (clk),
    .reset       (reset),
    .write_enable(write_enable),
    .write_data  (write_data),
    .write_code  (write_code)
);

bind pmt_rr_arb pmt_rr_arb_checker #(
    .N(N)
) u_checker (
    .clk    (clk),
    .reset  (reset),
    .request(request),
    .accept (accept),
    .grant  (grant)
);

bind pmt_ecc_ram_mirror pmt_ecc_ram_mirror_checker #(
    .DEPTH(DEPTH)
) u_checker (
    .clk          (clk),
    .reset        (reset),
    .write_enable (write_enable),
    .write_address(write_address),
    .read_enable  (read_enable),
    .read_address (read_address),
    .scrub_read   (scrub_read),
    .fix_valid    (fix_valid),
    .fix_write    (fix_write),
    .fix_address  (fix_address)
);

bind pmt_ecc_ram_granule pmt_ecc_ram_checker #(
    .DEPTH(DEPTH)
) u_checker (
    .clk          (clk),
    .reset        (reset),
    .write_enable (write_enable),
    .write_address(write_address),
    .read_enable  (read_enable),
    .read_address (read_address),
    .scrub_read   (scrub_read),
    .scrub_write  (fix_write)
);

// An entry marked with a double-bit error leaves the order check
bind pmt_ecc_fifo pmt_sync_fifo_checker #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_checker (
    .clk      (clk),
    .reset    (reset || (out_valid && out_error)),
    .in_valid (in_valid),
    .in_ready (in_ready),
    .in_data  (in_data),
    .out_valid(out_valid),
    .out_ready(out_ready),
    .out_data (out_data),
    .count    (count)
);

// The spare is valid only beside a valid output, so the two add up to a count
bind pmt_input_stage pmt_sync_fifo_checker #(
    .WIDTH(WIDTH),
    .DEPTH(2)
) u_checker (
    .clk      (clk),
    .reset    (reset),
    .in_valid (in_valid),
    .in_ready (in_ready),
    .in_data  (in_data),
    .out_valid(out_valid),
    .out_ready(out_ready),
    .out_data (out_data),
    .count    ({out_valid && spare_valid, out_valid != spare_valid})
);
