// =============================================================================
// pmt_pkt_if.sv : admitted packets from ingest to reorder
// =============================================================================

interface pmt_pkt_if;
  import pmt_pkg::*;

  // Header of an admitted packet
  logic                            start;
  beam_t                           beam;
  channel_block_t                  channel_block;
  seq_t                            seq;

  // Payload, channel 8i+k in bits 8k+7:8k of word i
  logic                            word_valid;
  logic           [MAC_DATA_W-1:0] word;

  // End of frame, good only for a clean FCS and length
  logic                            done;
  logic                            good;

  modport source(output start, beam, channel_block, seq, word_valid, word, done, good);
  modport sink(input start, beam, channel_block, seq, word_valid, word, done, good);
endinterface
