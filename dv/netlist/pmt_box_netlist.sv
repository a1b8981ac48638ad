// =============================================================================
// pmt_box_netlist.sv : pmt_box ports around its netlist
// =============================================================================

module pmt_box
  import pmt_pkg::*;
(
    input  logic                  clk,
    input  logic                  reset,
    input  pmt_pkg::cfg_search_t  cfg_search[2],
           pmt_fine_if.sink       fine,
           pmt_box_if.source      box,
           pmt_count_if.source    count,
           pmt_log_if.source      log,
           pmt_scrub_if.responder scrub,
    output logic                  cleared
);

  // Unpacked arrays are flattened with element 0 in the top bits
  localparam int CFG_SEARCH_W = $bits(pmt_pkg::cfg_search_t);
  logic [2*CFG_SEARCH_W-1:0] cfg_search_bits;

  for (genvar index = 0; index < 2; index++) begin : g_cfg_search
    assign cfg_search_bits[(2-1-index)*CFG_SEARCH_W+:CFG_SEARCH_W] = cfg_search[index];
  end

  // Interface ports of the netlist are flattened to interface.signal names
  pmt_box_netlist u_netlist (
      .clk                  (clk),
      .reset                (reset),
      .cfg_search           (cfg_search_bits),
      .\fine.bank           (fine.bank),
      .\fine.beam           (fine.beam),
      .\fine.block          (fine.block),
      .\fine.epoch_start    (fine.epoch_start),
      .\fine.first          (fine.first),
      .\fine.last           (fine.last),
      .\fine.ready          (fine.ready),
      .\fine.sample         (fine.sample),
      .\fine.trial          (fine.trial),
      .\fine.valid          (fine.valid),
      .\fine.value          (fine.value),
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
      .\count.beam          (count.beam),
      .\count.counter       (count.counter),
      .\count.valid         (count.valid),
      .\log.event_entry     (log.event_entry),
      .\log.ready           (log.ready),
      .\log.valid           (log.valid),
      .\scrub.corrected     (scrub.corrected),
      .\scrub.tick          (scrub.tick),
      .\scrub.uncorrectable (scrub.uncorrectable),
      .cleared              (cleared)
  );

endmodule
