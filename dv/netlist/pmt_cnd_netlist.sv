// =============================================================================
// pmt_cnd_netlist.sv : pmt_cnd ports around its netlist
// =============================================================================

module pmt_cnd
  import pmt_pkg::*;
(
    input logic                  clk,
    input logic                  reset,
    input pmt_pkg::cfg_search_t  cfg_search[2],
          pmt_box_if.sink        box,
          pmt_record_if.source   record,
          pmt_offer_if.source    offer,
          pmt_count_if.source    count,
          pmt_log_if.source      log,
          pmt_scrub_if.responder scrub,

    // RAM clear and beam-block retirement, to the register block
    output logic  cleared,
    output logic  block_retired,
    output beam_t retired_beam,
    output logic  retired_bank
);

  // Unpacked arrays are flattened with element 0 in the top bits
  localparam int CFG_SEARCH_W = $bits(pmt_pkg::cfg_search_t);
  logic [2*CFG_SEARCH_W-1:0] cfg_search_bits;

  for (genvar index = 0; index < 2; index++) begin : g_cfg_search
    assign cfg_search_bits[(2-1-index)*CFG_SEARCH_W+:CFG_SEARCH_W] = cfg_search[index];
  end

  // Interface ports of the netlist are flattened to interface.signal names
  pmt_cnd_netlist u_netlist (
      .clk                  (clk),
      .reset                (reset),
      .cfg_search           (cfg_search_bits),
      .\box.bank            (box.bank),
      .\box.beam            (box.beam),
      .\box.block           (box.block),
      .\box.epoch_start     (box.epoch_start),
      .\box.first           (box.first),
      .\box.last            (box.last),
      .\box.ready           (box.ready),
      .\box.sample          (box.sample),
      .\box.snr             (box.snr),
      .\box.snr_valid       (box.snr_valid),
      .\box.trial           (box.trial),
      .\box.valid           (box.valid),
      .\box.valid_fraction  (box.valid_fraction),
      .\box.width_index     (box.width_index),
      .\record.chain        (record.chain),
      .\record.credit       (record.credit),
      .\record.ready        (record.ready),
      .\record.record       (record.record),
      .\record.valid        (record.valid),
      .\offer.block_done    (offer.block_done),
      .\offer.done_beam     (offer.done_beam),
      .\offer.done_block    (offer.done_block),
      .\offer.mark          (offer.mark),
      .\offer.mark_valid    (offer.mark_valid),
      .\offer.offer         (offer.offer),
      .\offer.offer_ready   (offer.offer_ready),
      .\offer.offer_valid   (offer.offer_valid),
      .\count.beam          (count.beam),
      .\count.counter       (count.counter),
      .\count.valid         (count.valid),
      .\log.event_entry     (log.event_entry),
      .\log.ready           (log.ready),
      .\log.valid           (log.valid),
      .\scrub.corrected     (scrub.corrected),
      .\scrub.tick          (scrub.tick),
      .\scrub.uncorrectable (scrub.uncorrectable),
      .cleared              (cleared),
      .block_retired        (block_retired),
      .retired_beam         (retired_beam),
      .retired_bank         (retired_bank)
  );

endmodule
