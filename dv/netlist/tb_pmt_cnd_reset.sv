// =============================================================================
// tb_pmt_cnd_reset.sv : pmt_cnd netlist leaving reset from X
// =============================================================================

`timescale 1ns / 1ps

module tb_pmt_cnd_reset;

  localparam int RESET_CYCLES = 16;
  localparam int WATCH_CYCLES = 512;

  logic         clk = 1'b0;
  logic         reset = 1'b1;
  logic         box_ready;
  logic [ 15:0] record_chain;
  logic [255:0] record_record;
  logic         record_valid;
  logic         offer_block_done;
  logic [  1:0] offer_done_beam;
  logic [ 26:0] offer_done_block;
  logic [ 40:0] offer_mark;
  logic         offer_mark_valid;
  logic [ 59:0] offer_offer;
  logic         offer_offer_valid;
  logic [  1:0] count_beam;
  logic [  7:0] count_counter;
  logic         count_valid;
  logic [ 51:0] log_event_entry;
  logic         log_valid;
  logic [  6:0] scrub_corrected;
  logic [  6:0] scrub_uncorrectable;
  logic         cleared;
  logic         block_retired;
  logic [  1:0] retired_beam;
  logic         retired_bank;

  always #1.25 clk = ~clk;

  // Every input is driven and idle, so only the flops start unknown
  pmt_cnd_netlist u_dut (
      .clk                  (clk),
      .reset                (reset),
      .cfg_search           ('0),
      .\box.bank            (1'b0),
      .\box.beam            ('0),
      .\box.block           ('0),
      .\box.epoch_start     (1'b0),
      .\box.first           (1'b0),
      .\box.last            (1'b0),
      .\box.ready           (box_ready),
      .\box.sample          ('0),
      .\box.snr             ('0),
      .\box.snr_valid       (1'b0),
      .\box.trial           ('0),
      .\box.valid           (1'b0),
      .\box.valid_fraction  ('0),
      .\box.width_index     ('0),
      .\record.chain        (record_chain),
      .\record.credit       (2'd0),
      .\record.ready        (1'b1),
      .\record.record       (record_record),
      .\record.valid        (record_valid),
      .\offer.block_done    (offer_block_done),
      .\offer.done_beam     (offer_done_beam),
      .\offer.done_block    (offer_done_block),
      .\offer.mark          (offer_mark),
      .\offer.mark_valid    (offer_mark_valid),
      .\offer.offer         (offer_offer),
      .\offer.offer_ready   (1'b1),
      .\offer.offer_valid   (offer_offer_valid),
      .\count.beam          (count_beam),
      .\count.counter       (count_counter),
      .\count.valid         (count_valid),
      .\log.event_entry     (log_event_entry),
      .\log.ready           (1'b1),
      .\log.valid           (log_valid),
      .\scrub.corrected     (scrub_corrected),
      .\scrub.tick          (1'b0),
      .\scrub.uncorrectable (scrub_uncorrectable),
      .cleared              (cleared),
      .block_retired        (block_retired),
      .retired_beam         (retired_beam),
      .retired_bank         (retired_bank)
  );

  // Control outputs: handshakes, strobes and status, not the fields that a valid qualifies
  wire [22:0] control = {
    box_ready,
    record_valid,
    offer_block_done,
    offer_mark_valid,
    offer_offer_valid,
    count_valid,
    log_valid,
    scrub_corrected,
    scrub_uncorrectable,
    cleared,
    block_retired
  };

  task automatic show_unknown();
    if ((^box_ready) === 1'bx) $display("  box.ready unknown: %b", box_ready);
    if ((^record_valid) === 1'bx) $display("  record.valid unknown: %b", record_valid);
    if ((^offer_block_done) === 1'bx) $display("  offer.block_done unknown: %b", offer_block_done);
    if ((^offer_mark_valid) === 1'bx) $display("  offer.mark_valid unknown: %b", offer_mark_valid);
    if ((^offer_offer_valid) === 1'bx)
      $display("  offer.offer_valid unknown: %b", offer_offer_valid);
    if ((^count_valid) === 1'bx) $display("  count.valid unknown: %b", count_valid);
    if ((^log_valid) === 1'bx) $display("  log.valid unknown: %b", log_valid);
    if ((^scrub_corrected) === 1'bx) $display("  scrub.corrected unknown: %b", scrub_corrected);
    if ((^scrub_uncorrectable) === 1'bx)
      $display("  scrub.uncorrectable unknown: %b", scrub_uncorrectable);
    if ((^cleared) === 1'bx) $display("  cleared unknown: %b", cleared);
    if ((^block_retired) === 1'bx) $display("  block_retired unknown: %b", block_retired);
  endtask

  task automatic release_reset();
    reset <= 1'b0;
  endtask

  `include "pmt_reset_watch.svh"

endmodule
