// =============================================================================
// tb_pmt_coi_reset.sv : pmt_coi netlist leaving reset from X
// =============================================================================

`timescale 1ns / 1ps

module tb_pmt_coi_reset;

  localparam int RESET_CYCLES = 16;
  localparam int WATCH_CYCLES = 512;

  logic         clk = 1'b0;
  logic         reset = 1'b1;
  logic         record_in_ready;
  logic [  1:0] record_in_credit;
  logic         offer_offer_ready;
  logic [ 15:0] record_out_chain;
  logic [255:0] record_out_record;
  logic         record_out_valid;
  logic         m_axis_trigger_tvalid;
  logic [ 63:0] m_axis_trigger_tdata;
  logic         m_axis_trigger_tlast;
  logic [  1:0] count_beam;
  logic [  7:0] count_counter;
  logic         count_valid;
  logic [ 51:0] log_event_entry;
  logic         log_valid;
  logic [  1:0] log_dropped;
  logic [  6:0] scrub_corrected;
  logic [  6:0] scrub_uncorrectable;

  always #1.25 clk = ~clk;

  // Every input is driven and idle, so only the flops start unknown
  pmt_coi_netlist u_dut (
      .clk                   (clk),
      .reset                 (reset),
      .cfg_output            ('0),
      .beam_lost             ('0),
      .beam_ahead            ('0),
      .\record_in.chain      ('0),
      .\record_in.credit     (record_in_credit),
      .\record_in.ready      (record_in_ready),
      .\record_in.record     ('0),
      .\record_in.valid      (1'b0),
      .\offer.block_done     (1'b0),
      .\offer.done_beam      ('0),
      .\offer.done_block     ('0),
      .\offer.mark           ('0),
      .\offer.mark_valid     (1'b0),
      .\offer.offer          ('0),
      .\offer.offer_ready    (offer_offer_ready),
      .\offer.offer_valid    (1'b0),
      .\record_out.chain     (record_out_chain),
      .\record_out.credit    (2'd0),
      .\record_out.ready     (1'b1),
      .\record_out.record    (record_out_record),
      .\record_out.valid     (record_out_valid),
      .m_axis_trigger_tvalid (m_axis_trigger_tvalid),
      .m_axis_trigger_tready (1'b1),
      .m_axis_trigger_tdata  (m_axis_trigger_tdata),
      .m_axis_trigger_tlast  (m_axis_trigger_tlast),
      .\count.beam           (count_beam),
      .\count.counter        (count_counter),
      .\count.valid          (count_valid),
      .\log.event_entry      (log_event_entry),
      .\log.ready            (1'b1),
      .\log.valid            (log_valid),
      .log_dropped           (log_dropped),
      .\scrub.corrected      (scrub_corrected),
      .\scrub.tick           (1'b0),
      .\scrub.uncorrectable  (scrub_uncorrectable)
  );

  // Control outputs: handshakes, strobes and status, not the fields that a valid qualifies
  wire [23:0] control = {
    record_in_ready,
    record_in_credit,
    offer_offer_ready,
    record_out_valid,
    m_axis_trigger_tvalid,
    count_valid,
    log_valid,
    log_dropped,
    scrub_corrected,
    scrub_uncorrectable
  };

  task automatic show_unknown();
    if ((^record_in_ready) === 1'bx) $display("  record_in.ready unknown: %b", record_in_ready);
    if ((^record_in_credit) === 1'bx) $display("  record_in.credit unknown: %b", record_in_credit);
    if ((^offer_offer_ready) === 1'bx)
      $display("  offer.offer_ready unknown: %b", offer_offer_ready);
    if ((^record_out_valid) === 1'bx) $display("  record_out.valid unknown: %b", record_out_valid);
    if ((^m_axis_trigger_tvalid) === 1'bx)
      $display("  m_axis_trigger_tvalid unknown: %b", m_axis_trigger_tvalid);
    if ((^count_valid) === 1'bx) $display("  count.valid unknown: %b", count_valid);
    if ((^log_valid) === 1'bx) $display("  log.valid unknown: %b", log_valid);
    if ((^log_dropped) === 1'bx) $display("  log_dropped unknown: %b", log_dropped);
    if ((^scrub_corrected) === 1'bx) $display("  scrub.corrected unknown: %b", scrub_corrected);
    if ((^scrub_uncorrectable) === 1'bx)
      $display("  scrub.uncorrectable unknown: %b", scrub_uncorrectable);
  endtask

  task automatic release_reset();
    reset <= 1'b0;
  endtask

  `include "pmt_reset_watch.svh"

endmodule
