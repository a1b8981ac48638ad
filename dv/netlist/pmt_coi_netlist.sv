// =============================================================================
// pmt_coi_netlist.sv : pmt_coi ports around its netlist
// =============================================================================

module pmt_coi
  import pmt_pkg::*;
  import pmt_coi_pkg::*;
(
    input  logic                                  clk,
    input  logic                                  reset,
    input  pmt_pkg::cfg_output_t                  cfg_output,
    input  logic                  [NUM_BEAMS-1:0] beam_lost,
    input  logic                  [NUM_BEAMS-1:0] beam_ahead,
           pmt_record_if.sink                     record_in,
           pmt_offer_if.sink                      offer,
           pmt_record_if.source                   record_out,
    output logic                                  m_axis_trigger_tvalid,
    input  logic                                  m_axis_trigger_tready,
    output logic                  [         63:0] m_axis_trigger_tdata,
    output logic                                  m_axis_trigger_tlast,
           pmt_count_if.source                    count,
           pmt_log_if.source                      log,
    output logic                  [          1:0] log_dropped,
           pmt_scrub_if.responder                 scrub
);

  // Interface ports of the netlist are flattened to interface.signal names
  pmt_coi_netlist u_netlist (
      .clk                   (clk),
      .reset                 (reset),
      .cfg_output            (cfg_output),
      .beam_lost             (beam_lost),
      .beam_ahead            (beam_ahead),
      .\record_in.chain      (record_in.chain),
      .\record_in.credit     (record_in.credit),
      .\record_in.ready      (record_in.ready),
      .\record_in.record     (record_in.record),
      .\record_in.valid      (record_in.valid),
      .\offer.block_done     (offer.block_done),
      .\offer.done_beam      (offer.done_beam),
      .\offer.done_block     (offer.done_block),
      .\offer.mark           (offer.mark),
      .\offer.mark_valid     (offer.mark_valid),
      .\offer.offer          (offer.offer),
      .\offer.offer_ready    (offer.offer_ready),
      .\offer.offer_valid    (offer.offer_valid),
      .\record_out.chain     (record_out.chain),
      .\record_out.credit    (record_out.credit),
      .\record_out.ready     (record_out.ready),
      .\record_out.record    (record_out.record),
      .\record_out.valid     (record_out.valid),
      .m_axis_trigger_tvalid (m_axis_trigger_tvalid),
      .m_axis_trigger_tready (m_axis_trigger_tready),
      .m_axis_trigger_tdata  (m_axis_trigger_tdata),
      .m_axis_trigger_tlast  (m_axis_trigger_tlast),
      .\count.beam           (count.beam),
      .\count.counter        (count.counter),
      .\count.valid          (count.valid),
      .\log.event_entry      (log.event_entry),
      .\log.ready            (log.ready),
      .\log.valid            (log.valid),
      .log_dropped           (log_dropped),
      .\scrub.corrected      (scrub.corrected),
      .\scrub.tick           (scrub.tick),
      .\scrub.uncorrectable  (scrub.uncorrectable)
  );

endmodule
