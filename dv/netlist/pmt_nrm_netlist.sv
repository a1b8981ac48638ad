// =============================================================================
// pmt_nrm_netlist.sv : pmt_nrm ports around its netlist
// =============================================================================

module pmt_nrm
  import pmt_pkg::*;
#(
    parameter bit ENABLE_ZERO_DM = 1'b1
) (
    input  logic                  clk,
    input  logic                  reset,
    input  cfg_search_t           cfg_search[2],
           pmt_slot_if.sink       slot,
           pmt_spectrum_if.source spectrum,
           pmt_count_if.source    count,
           pmt_log_if.source      log,
           pmt_scrub_if.responder scrub,
    output logic                  cleared
);

  if (!ENABLE_ZERO_DM) begin : g_enable_zero_dm
    $error("the netlist is of the default build, with ENABLE_ZERO_DM set");
  end

  // Unpacked arrays are flattened with element 0 in the top bits
  localparam int CFG_SEARCH_W = $bits(cfg_search_t);
  logic [2*CFG_SEARCH_W-1:0] cfg_search_bits;

  for (genvar index = 0; index < 2; index++) begin : g_cfg_search
    assign cfg_search_bits[(2-1-index)*CFG_SEARCH_W+:CFG_SEARCH_W] = cfg_search[index];
  end

  // Interface ports of the netlist are flattened to interface.signal names
  pmt_nrm_netlist u_netlist (
      .clk                   (clk),
      .reset                 (reset),
      .cfg_search            (cfg_search_bits),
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
      .\spectrum.bank        (spectrum.bank),
      .\spectrum.beam        (spectrum.beam),
      .\spectrum.data        (spectrum.data),
      .\spectrum.epoch_start (spectrum.epoch_start),
      .\spectrum.invalid     (spectrum.invalid),
      .\spectrum.last        (spectrum.last),
      .\spectrum.ready       (spectrum.ready),
      .\spectrum.seq         (spectrum.seq),
      .\spectrum.valid       (spectrum.valid),
      .\count.beam           (count.beam),
      .\count.counter        (count.counter),
      .\count.valid          (count.valid),
      .\log.event_entry      (log.event_entry),
      .\log.ready            (log.ready),
      .\log.valid            (log.valid),
      .\scrub.corrected      (scrub.corrected),
      .\scrub.tick           (scrub.tick),
      .\scrub.uncorrectable  (scrub.uncorrectable),
      .cleared               (cleared)
  );

endmodule
