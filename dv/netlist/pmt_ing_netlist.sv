// =============================================================================
// pmt_ing_netlist.sv : pmt_ing ports around its netlist
// =============================================================================

module pmt_ing
  import pmt_pkg::*;
(
    // MAC stream domain
    input  logic                  mac_clk,
    input  logic                  mac_reset,
    input  logic                  s_axis_mac_tvalid,
    output logic                  s_axis_mac_tready,
    input  logic [MAC_DATA_W-1:0] s_axis_mac_tdata,
    input  logic [           7:0] s_axis_mac_tkeep,
    input  logic                  s_axis_mac_tlast,
    input  logic [           0:0] s_axis_mac_tuser,

    // Core domain
    input logic               clk,
    input logic               reset,
    input cfg_network_t       cfg_network,
    input binding_t           bindings   [BINDING_ENTRIES],
          pmt_pkt_if.source   pkt,
          pmt_count_if.source count,
          pmt_log_if.source   log
);

  // Unpacked arrays are flattened with element 0 in the top bits
  localparam int BINDINGS_W = $bits(binding_t);
  logic [BINDING_ENTRIES*BINDINGS_W-1:0] bindings_bits;

  for (genvar index = 0; index < BINDING_ENTRIES; index++) begin : g_bindings
    assign bindings_bits[(BINDING_ENTRIES-1-index)*BINDINGS_W+:BINDINGS_W] = bindings[index];
  end

  // Interface ports of the netlist are flattened to interface.signal names
  pmt_ing_netlist u_netlist (
      .mac_clk            (mac_clk),
      .mac_reset          (mac_reset),
      .s_axis_mac_tvalid  (s_axis_mac_tvalid),
      .s_axis_mac_tready  (s_axis_mac_tready),
      .s_axis_mac_tdata   (s_axis_mac_tdata),
      .s_axis_mac_tkeep   (s_axis_mac_tkeep),
      .s_axis_mac_tlast   (s_axis_mac_tlast),
      .s_axis_mac_tuser   (s_axis_mac_tuser),
      .clk                (clk),
      .reset              (reset),
      .cfg_network        (cfg_network),
      .bindings           (bindings_bits),
      .\pkt.beam          (pkt.beam),
      .\pkt.channel_block (pkt.channel_block),
      .\pkt.done          (pkt.done),
      .\pkt.good          (pkt.good),
      .\pkt.seq           (pkt.seq),
      .\pkt.start         (pkt.start),
      .\pkt.word          (pkt.word),
      .\pkt.word_valid    (pkt.word_valid),
      .\count.beam        (count.beam),
      .\count.counter     (count.counter),
      .\count.valid       (count.valid),
      .\log.event_entry   (log.event_entry),
      .\log.ready         (log.ready),
      .\log.valid         (log.valid)
  );

endmodule
