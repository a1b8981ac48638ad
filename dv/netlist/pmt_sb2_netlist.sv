// =============================================================================
// pmt_sb2_netlist.sv : pmt_sb2 ports around its netlist
// =============================================================================

module pmt_sb2 (
    input logic clk,
    input logic reset,

    input pmt_pkg::cfg_memory_t cfg_memory,

    pmt_token_if.sink         token,
    pmt_window_read_if.client window_read,
    pmt_fine_if.source        fine,
    pmt_token_if.source       done,
    pmt_table_if.holder       delay_table,
    pmt_count_if.source       count,
    pmt_log_if.source         log,
    pmt_scrub_if.responder    scrub,

    output logic busy,

    output logic cleared
);

  // Interface ports of the netlist are flattened to interface.signal names
  pmt_sb2_netlist u_netlist (
      .clk                        (clk),
      .reset                      (reset),
      .cfg_memory                 (cfg_memory),
      .\token.ready               (token.ready),
      .\token.token               (token.token),
      .\token.valid               (token.valid),
      .\window_read.req_beam      (window_read.req_beam),
      .\window_read.req_beats     (window_read.req_beats),
      .\window_read.req_first_seq (window_read.req_first_seq),
      .\window_read.req_ready     (window_read.req_ready),
      .\window_read.req_subband   (window_read.req_subband),
      .\window_read.req_tag       (window_read.req_tag),
      .\window_read.req_trial     (window_read.req_trial),
      .\window_read.req_valid     (window_read.req_valid),
      .\window_read.rsp_data      (window_read.rsp_data),
      .\window_read.rsp_invalid   (window_read.rsp_invalid),
      .\window_read.rsp_last      (window_read.rsp_last),
      .\window_read.rsp_tag       (window_read.rsp_tag),
      .\window_read.rsp_valid     (window_read.rsp_valid),
      .\fine.bank                 (fine.bank),
      .\fine.beam                 (fine.beam),
      .\fine.block                (fine.block),
      .\fine.epoch_start          (fine.epoch_start),
      .\fine.first                (fine.first),
      .\fine.last                 (fine.last),
      .\fine.ready                (fine.ready),
      .\fine.sample               (fine.sample),
      .\fine.trial                (fine.trial),
      .\fine.valid                (fine.valid),
      .\fine.value                (fine.value),
      .\done.ready                (done.ready),
      .\done.token                (done.token),
      .\done.valid                (done.valid),
      .\delay_table.active_bank   (delay_table.active_bank),
      .\delay_table.bank_busy     (delay_table.bank_busy),
      .\delay_table.load_error    (delay_table.load_error),
      .\delay_table.plan_cost     (delay_table.plan_cost),
      .\delay_table.write_address (delay_table.write_address),
      .\delay_table.write_bank    (delay_table.write_bank),
      .\delay_table.write_data    (delay_table.write_data),
      .\delay_table.write_valid   (delay_table.write_valid),
      .\count.beam                (count.beam),
      .\count.counter             (count.counter),
      .\count.valid               (count.valid),
      .\log.event_entry           (log.event_entry),
      .\log.ready                 (log.ready),
      .\log.valid                 (log.valid),
      .\scrub.corrected           (scrub.corrected),
      .\scrub.tick                (scrub.tick),
      .\scrub.uncorrectable       (scrub.uncorrectable),
      .busy                       (busy),
      .cleared                    (cleared)
  );

endmodule
