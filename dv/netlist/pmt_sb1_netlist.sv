// =============================================================================
// pmt_sb1_netlist.sv : pmt_sb1 ports around its netlist
// =============================================================================

module pmt_sb1 (
    input logic clk,
    input logic reset,

           pmt_token_if.sink          token,
           pmt_tile_read_if.client    tile_read,
           pmt_series_write_if.client series_write,
           pmt_token_if.source        done,
           pmt_table_if.holder        plan_table,
           pmt_count_if.source        count,
           pmt_log_if.source          log,
           pmt_scrub_if.responder     scrub,
    output logic                      cleared
);

  // Interface ports of the netlist are flattened to interface.signal names
  pmt_sb1_netlist u_netlist (
      .clk                       (clk),
      .reset                     (reset),
      .\token.ready              (token.ready),
      .\token.token              (token.token),
      .\token.valid              (token.valid),
      .\tile_read.req_beam       (tile_read.req_beam),
      .\tile_read.req_ready      (tile_read.req_ready),
      .\tile_read.req_seq        (tile_read.req_seq),
      .\tile_read.req_tile       (tile_read.req_tile),
      .\tile_read.req_valid      (tile_read.req_valid),
      .\tile_read.rsp_data       (tile_read.rsp_data),
      .\tile_read.rsp_invalid    (tile_read.rsp_invalid),
      .\tile_read.rsp_last       (tile_read.rsp_last),
      .\tile_read.rsp_valid      (tile_read.rsp_valid),
      .\series_write.beam        (series_write.beam),
      .\series_write.block       (series_write.block),
      .\series_write.data        (series_write.data),
      .\series_write.last        (series_write.last),
      .\series_write.ready       (series_write.ready),
      .\series_write.subband     (series_write.subband),
      .\series_write.trial       (series_write.trial),
      .\series_write.valid       (series_write.valid),
      .\done.ready               (done.ready),
      .\done.token               (done.token),
      .\done.valid               (done.valid),
      .\plan_table.active_bank   (plan_table.active_bank),
      .\plan_table.bank_busy     (plan_table.bank_busy),
      .\plan_table.load_error    (plan_table.load_error),
      .\plan_table.plan_cost     (plan_table.plan_cost),
      .\plan_table.write_address (plan_table.write_address),
      .\plan_table.write_bank    (plan_table.write_bank),
      .\plan_table.write_data    (plan_table.write_data),
      .\plan_table.write_valid   (plan_table.write_valid),
      .\count.beam               (count.beam),
      .\count.counter            (count.counter),
      .\count.valid              (count.valid),
      .\log.event_entry          (log.event_entry),
      .\log.ready                (log.ready),
      .\log.valid                (log.valid),
      .\scrub.corrected          (scrub.corrected),
      .\scrub.tick               (scrub.tick),
      .\scrub.uncorrectable      (scrub.uncorrectable),
      .cleared                   (cleared)
  );

endmodule
