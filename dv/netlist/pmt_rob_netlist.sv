// =============================================================================
// pmt_rob_netlist.sv : pmt_rob ports around its netlist
// =============================================================================

module pmt_rob
  import pmt_pkg::*;
(
    input  logic                                  clk,
    input  logic                                  reset,
    input  cfg_reorder_t                          cfg_reorder,
    input  logic                                  commit_pending,
    input  block_t                                commit_block,
    input  logic                                  commit_new_epoch,
    input  logic                                  current_bank,
    output logic                                  commit_passed,
    output logic                  [NUM_BEAMS-1:0] beam_lost,
    output logic                  [NUM_BEAMS-1:0] beam_ahead,
           pmt_pkt_if.sink                        pkt,
           pmt_slot_if.source                     slot,
           pmt_count_if.source                    count,
           pmt_log_if.source                      log,
           pmt_scrub_if.responder                 scrub
);

  // Interface ports of the netlist are flattened to interface.signal names
  pmt_rob_netlist u_netlist (
      .clk                   (clk),
      .reset                 (reset),
      .cfg_reorder           (cfg_reorder),
      .commit_pending        (commit_pending),
      .commit_block          (commit_block),
      .commit_new_epoch      (commit_new_epoch),
      .current_bank          (current_bank),
      .commit_passed         (commit_passed),
      .beam_lost             (beam_lost),
      .beam_ahead            (beam_ahead),
      .\pkt.beam             (pkt.beam),
      .\pkt.channel_block    (pkt.channel_block),
      .\pkt.done             (pkt.done),
      .\pkt.good             (pkt.good),
      .\pkt.seq              (pkt.seq),
      .\pkt.start            (pkt.start),
      .\pkt.word             (pkt.word),
      .\pkt.word_valid       (pkt.word_valid),
      .\slot.free_buffer     (slot.free_buffer),
      .\slot.free_valid      (slot.free_valid),
      .\slot.read_buffer     (slot.read_buffer),
      .\slot.read_data       (slot.read_data),
      .\slot.read_data_valid (slot.read_data_valid),
      .\slot.read_error      (slot.read_error),
      .\slot.read_valid      (slot.read_valid),
      .\slot.read_word       (slot.read_word),
      .\slot.ready           (slot.ready),
      .\slot.token           (slot.token),
      .\slot.valid           (slot.valid),
      .\count.beam           (count.beam),
      .\count.counter        (count.counter),
      .\count.valid          (count.valid),
      .\log.event_entry      (log.event_entry),
      .\log.ready            (log.ready),
      .\log.valid            (log.valid),
      .\scrub.corrected      (scrub.corrected),
      .\scrub.tick           (scrub.tick),
      .\scrub.uncorrectable  (scrub.uncorrectable)
  );

endmodule
