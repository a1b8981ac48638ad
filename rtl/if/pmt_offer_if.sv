// =============================================================================
// pmt_offer_if.sv : trigger offers and coincidence marks from clustering
// =============================================================================

interface pmt_offer_if;
  import pmt_pkg::*;

  // Trigger offers
  logic           offer_valid;
  logic           offer_ready;
  trigger_offer_t offer;

  // Above-threshold event marks, never stalled
  logic           mark_valid;
  event_mark_t    mark;

  // End of a beam-block at clustering
  logic           block_done;
  beam_t          done_beam;
  block_t         done_block;

  modport source(
      output offer_valid, offer, mark_valid, mark, block_done, done_beam, done_block,
      input offer_ready
  );
  modport sink(
      input offer_valid, offer, mark_valid, mark, block_done, done_beam, done_block,
      output offer_ready
  );
endinterface
