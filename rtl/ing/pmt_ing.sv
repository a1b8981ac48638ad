// =============================================================================
// pmt_ing.sv : MAC stream ingest, parsing and admission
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

  localparam int FIFO_DEPTH_LOG2 = 4;
  localparam int FIFO_W = MAC_DATA_W + 8 + 3;

  // ---------------------------------------------------------------------------
  // MAC side
  // ---------------------------------------------------------------------------
  logic              write_ready;
  logic              write_in_reset;
  logic              write_fire;
  logic              mac_in_frame;
  logic [FIFO_W-1:0] write_word;

  assign s_axis_mac_tready = write_ready && !write_in_reset;
  assign write_fire = s_axis_mac_tvalid && s_axis_mac_tready;
  assign write_word = {
    !mac_in_frame, s_axis_mac_tuser[0], s_axis_mac_tlast, s_axis_mac_tkeep, s_axis_mac_tdata
  };

  // Frame position survives a core-only reset, so a tail is not taken as a start
  always_ff @(posedge mac_clk) begin
    if (mac_reset) begin
      mac_in_frame <= 1'b0;
    end else if (write_fire) begin
      mac_in_frame <= !s_axis_mac_tlast;
    end
  end

  // ---------------------------------------------------------------------------
  // Clock crossing
  // ---------------------------------------------------------------------------
  logic              read_valid;
  logic [FIFO_W-1:0] read_word;
  logic              read_in_reset;

  pmt_async_fifo #(
      .WIDTH     (FIFO_W),
      .DEPTH_LOG2(FIFO_DEPTH_LOG2)
  ) u_fifo (
      .wr_clk     (mac_clk),
      .wr_reset   (mac_reset),
      .wr_valid   (s_axis_mac_tvalid),
      .wr_ready   (write_ready),
      .wr_data    (write_word),
      .wr_in_reset(write_in_reset),
      .rd_clk     (clk),
      .rd_reset   (reset),
      .rd_valid   (read_valid),
      .rd_ready   (1'b1),
      .rd_data    (read_word),
      .rd_in_reset(read_in_reset)
  );

  // ---------------------------------------------------------------------------
  // Parser and admission
  // ---------------------------------------------------------------------------
  logic              outcome_valid;
  ing_event_t        outcome;
  logic              outcome_cut;
  logic       [15:0] outcome_length;
  beam_t             outcome_beam;
  logic       [ 3:0] outcome_entry;
  logic       [11:0] outcome_vid;
  logic       [15:0] outcome_source;

  pmt_ing_parser u_parser (
      .clk           (clk),
      .reset         (reset),
      .cfg_network   (cfg_network),
      .bindings      (bindings),
      .in_valid      (read_valid && !read_in_reset),
      .in_word       (read_word),
      .fifo_in_reset (read_in_reset),
      .pkt           (pkt),
      .outcome_valid (outcome_valid),
      .outcome       (outcome),
      .outcome_cut   (outcome_cut),
      .outcome_length(outcome_length),
      .outcome_beam  (outcome_beam),
      .outcome_entry (outcome_entry),
      .outcome_vid   (outcome_vid),
      .outcome_source(outcome_source)
  );

  // ---------------------------------------------------------------------------
  // Counters, learned bindings and error log
  // ---------------------------------------------------------------------------
  pmt_ing_report u_report (
      .clk           (clk),
      .reset         (reset),
      .outcome_valid (outcome_valid),
      .outcome       (outcome),
      .outcome_cut   (outcome_cut),
      .outcome_length(outcome_length),
      .outcome_beam  (outcome_beam),
      .outcome_entry (outcome_entry),
      .outcome_vid   (outcome_vid),
      .outcome_source(outcome_source),
      .count         (count),
      .log           (log)
  );

endmodule
