// =============================================================================
// pmt_top.sv : Piemontite-FRB top level with flat ports
// =============================================================================

module pmt_top
  import pmt_pkg::*;
#(
    parameter bit ENABLE_COINCIDENCE = 1'b1,
    parameter bit ENABLE_ZERO_DM = 1'b1
) (
    // MAC stream domain
    input  logic                    mac_clk,
    input  logic                    mac_reset_n,
    input  logic                    s_axis_mac_tvalid,
    output logic                    s_axis_mac_tready,
    input  logic [  MAC_DATA_W-1:0] s_axis_mac_tdata,
    input  logic [MAC_DATA_W/8-1:0] s_axis_mac_tkeep,
    input  logic                    s_axis_mac_tlast,
    input  logic [             0:0] s_axis_mac_tuser,

    // Core domain
    input logic clk,
    input logic reset_n,

    // DRAM
    output logic [    DRAM_ID_W-1:0] m_axi_dram_awid,
    output logic [  DRAM_ADDR_W-1:0] m_axi_dram_awaddr,
    output logic [              7:0] m_axi_dram_awlen,
    output logic [              2:0] m_axi_dram_awsize,
    output logic [              1:0] m_axi_dram_awburst,
    output logic                     m_axi_dram_awvalid,
    input  logic                     m_axi_dram_awready,
    output logic [  DRAM_DATA_W-1:0] m_axi_dram_wdata,
    output logic [DRAM_DATA_W/8-1:0] m_axi_dram_wstrb,
    output logic                     m_axi_dram_wlast,
    output logic                     m_axi_dram_wvalid,
    input  logic                     m_axi_dram_wready,
    input  logic [    DRAM_ID_W-1:0] m_axi_dram_bid,
    input  logic [              1:0] m_axi_dram_bresp,
    input  logic                     m_axi_dram_bvalid,
    output logic                     m_axi_dram_bready,
    output logic [    DRAM_ID_W-1:0] m_axi_dram_arid,
    output logic [  DRAM_ADDR_W-1:0] m_axi_dram_araddr,
    output logic [              7:0] m_axi_dram_arlen,
    output logic [              2:0] m_axi_dram_arsize,
    output logic [              1:0] m_axi_dram_arburst,
    output logic                     m_axi_dram_arvalid,
    input  logic                     m_axi_dram_arready,
    input  logic [    DRAM_ID_W-1:0] m_axi_dram_rid,
    input  logic [  DRAM_DATA_W-1:0] m_axi_dram_rdata,
    input  logic [              1:0] m_axi_dram_rresp,
    input  logic                     m_axi_dram_rlast,
    input  logic                     m_axi_dram_rvalid,
    output logic                     m_axi_dram_rready,

    // Host ring
    output logic [  HOST_ADDR_W-1:0] m_axi_host_awaddr,
    output logic [              7:0] m_axi_host_awlen,
    output logic [              2:0] m_axi_host_awsize,
    output logic [              1:0] m_axi_host_awburst,
    output logic                     m_axi_host_awvalid,
    input  logic                     m_axi_host_awready,
    output logic [  HOST_DATA_W-1:0] m_axi_host_wdata,
    output logic [HOST_DATA_W/8-1:0] m_axi_host_wstrb,
    output logic                     m_axi_host_wlast,
    output logic                     m_axi_host_wvalid,
    input  logic                     m_axi_host_wready,
    input  logic [              1:0] m_axi_host_bresp,
    input  logic                     m_axi_host_bvalid,
    output logic                     m_axi_host_bready,

    // Trigger stream
    output logic                      m_axis_trigger_tvalid,
    input  logic                      m_axis_trigger_tready,
    output logic [TRIGGER_DATA_W-1:0] m_axis_trigger_tdata,
    output logic                      m_axis_trigger_tlast,

    // Registers
    input  logic [CSR_ADDR_W-1:0] s_axil_awaddr,
    input  logic                  s_axil_awvalid,
    output logic                  s_axil_awready,
    input  logic [CSR_DATA_W-1:0] s_axil_wdata,
    input  logic [           3:0] s_axil_wstrb,
    input  logic                  s_axil_wvalid,
    output logic                  s_axil_wready,
    output logic [           1:0] s_axil_bresp,
    output logic                  s_axil_bvalid,
    input  logic                  s_axil_bready,
    input  logic [CSR_ADDR_W-1:0] s_axil_araddr,
    input  logic                  s_axil_arvalid,
    output logic                  s_axil_arready,
    output logic [CSR_DATA_W-1:0] s_axil_rdata,
    output logic [           1:0] s_axil_rresp,
    output logic                  s_axil_rvalid,
    input  logic                  s_axil_rready,
    output logic                  irq
);

  // ---------------------------------------------------------------------------
  // Resets
  // ---------------------------------------------------------------------------
  logic reset;
  logic mac_reset;

  assign reset     = !reset_n;
  assign mac_reset = !mac_reset_n;

  // ---------------------------------------------------------------------------
  // Unit connections
  // ---------------------------------------------------------------------------
  pmt_pkt_if pkt ();
  pmt_slot_if slot ();
  pmt_spectrum_if spectrum ();
  pmt_token_if sb1_token ();
  pmt_token_if sb1_done ();
  pmt_token_if sb2_token ();
  pmt_token_if sb2_done ();
  pmt_tile_read_if tile_read ();
  pmt_series_write_if series_write ();
  pmt_window_read_if window_read ();
  pmt_fine_if fine ();
  pmt_box_if box ();
  pmt_record_if records ();
  pmt_record_if output_records ();
  pmt_offer_if offers ();
  pmt_table_if plan_table ();
  pmt_table_if delay_table ();

  pmt_count_if count_ing ();
  pmt_count_if count_rob ();
  pmt_count_if count_nrm ();
  pmt_count_if count_mem ();
  pmt_count_if count_sb1 ();
  pmt_count_if count_sb2 ();
  pmt_count_if count_box ();
  pmt_count_if count_cnd ();
  pmt_count_if count_coi ();
  pmt_count_if count_dma ();

  pmt_log_if log_ing ();
  pmt_log_if log_rob ();
  pmt_log_if log_nrm ();
  pmt_log_if log_mem ();
  pmt_log_if log_sb1 ();
  pmt_log_if log_sb2 ();
  pmt_log_if log_box ();
  pmt_log_if log_cnd ();
  pmt_log_if log_coi ();
  logic [1:0] coi_log_dropped;
  pmt_log_if log_dma ();

  pmt_scrub_if scrub_nrm ();
  pmt_scrub_if scrub_rob ();
  pmt_scrub_if scrub_sb1 ();
  pmt_scrub_if scrub_sb2 ();
  pmt_scrub_if scrub_box ();
  pmt_scrub_if scrub_cnd ();
  pmt_scrub_if scrub_coi ();

  // Configuration
  cfg_network_t                 cfg_network;
  binding_t                     bindings         [BINDING_ENTRIES];
  cfg_reorder_t                 cfg_reorder;
  cfg_search_t                  cfg_search       [              2];
  cfg_memory_t                  cfg_memory;
  cfg_output_t                  cfg_output;
  logic                         commit_pending;
  block_t                       commit_block;
  logic                         commit_new_epoch;
  logic                         current_bank;
  logic                         commit_passed;

  // Status
  logic                         fatal_error;
  logic                         stage2_busy;
  logic                         dma_interrupt;
  logic         [         31:0] ring_producer;
  logic         [         31:0] ring_consumer;

  // Per-beam status of the reorder window
  logic         [NUM_BEAMS-1:0] rob_beam_lost;
  logic         [NUM_BEAMS-1:0] rob_beam_ahead;

  // ---------------------------------------------------------------------------
  // Front end
  // ---------------------------------------------------------------------------
  pmt_ing u_ing (
      .mac_clk          (mac_clk),
      .mac_reset        (mac_reset),
      .s_axis_mac_tvalid(s_axis_mac_tvalid),
      .s_axis_mac_tready(s_axis_mac_tready),
      .s_axis_mac_tdata (s_axis_mac_tdata),
      .s_axis_mac_tkeep (s_axis_mac_tkeep),
      .s_axis_mac_tlast (s_axis_mac_tlast),
      .s_axis_mac_tuser (s_axis_mac_tuser),
      .clk              (clk),
      .reset            (reset),
      .cfg_network      (cfg_network),
      .bindings         (bindings),
      .pkt              (pkt),
      .count            (count_ing),
      .log              (log_ing)
  );

  // RAM clears after reset and beam-block retirement
  logic  nrm_cleared;
  logic  sb1_cleared;
  logic  sb2_cleared;
  logic  box_cleared;
  logic  cnd_cleared;
  logic  rams_cleared;
  logic  block_retired;
  beam_t retired_beam;
  logic  retired_bank;

  assign rams_cleared = nrm_cleared && sb1_cleared && sb2_cleared && box_cleared && cnd_cleared;

  pmt_rob u_rob (
      .clk             (clk),
      .reset           (reset),
      .cfg_reorder     (cfg_reorder),
      .commit_pending  (commit_pending),
      .commit_block    (commit_block),
      .commit_new_epoch(commit_new_epoch),
      .current_bank    (current_bank),
      .commit_passed   (commit_passed),
      .beam_lost       (rob_beam_lost),
      .beam_ahead      (rob_beam_ahead),
      .pkt             (pkt),
      .slot            (slot),
      .count           (count_rob),
      .log             (log_rob),
      .scrub           (scrub_rob)
  );

  pmt_nrm #(
      .ENABLE_ZERO_DM(ENABLE_ZERO_DM)
  ) u_nrm (
      .clk       (clk),
      .reset     (reset),
      .cfg_search(cfg_search),
      .slot      (slot),
      .spectrum  (spectrum),
      .count     (count_nrm),
      .log       (log_nrm),
      .scrub     (scrub_nrm),
      .cleared   (nrm_cleared)
  );

  // ---------------------------------------------------------------------------
  // DRAM rings and dedispersion
  // ---------------------------------------------------------------------------
  pmt_mem u_mem (
      .clk               (clk),
      .reset             (reset),
      .cfg_memory        (cfg_memory),
      .m_axi_dram_awid   (m_axi_dram_awid),
      .m_axi_dram_awaddr (m_axi_dram_awaddr),
      .m_axi_dram_awlen  (m_axi_dram_awlen),
      .m_axi_dram_awsize (m_axi_dram_awsize),
      .m_axi_dram_awburst(m_axi_dram_awburst),
      .m_axi_dram_awvalid(m_axi_dram_awvalid),
      .m_axi_dram_awready(m_axi_dram_awready),
      .m_axi_dram_wdata  (m_axi_dram_wdata),
      .m_axi_dram_wstrb  (m_axi_dram_wstrb),
      .m_axi_dram_wlast  (m_axi_dram_wlast),
      .m_axi_dram_wvalid (m_axi_dram_wvalid),
      .m_axi_dram_wready (m_axi_dram_wready),
      .m_axi_dram_bid    (m_axi_dram_bid),
      .m_axi_dram_bresp  (m_axi_dram_bresp),
      .m_axi_dram_bvalid (m_axi_dram_bvalid),
      .m_axi_dram_bready (m_axi_dram_bready),
      .m_axi_dram_arid   (m_axi_dram_arid),
      .m_axi_dram_araddr (m_axi_dram_araddr),
      .m_axi_dram_arlen  (m_axi_dram_arlen),
      .m_axi_dram_arsize (m_axi_dram_arsize),
      .m_axi_dram_arburst(m_axi_dram_arburst),
      .m_axi_dram_arvalid(m_axi_dram_arvalid),
      .m_axi_dram_arready(m_axi_dram_arready),
      .m_axi_dram_rid    (m_axi_dram_rid),
      .m_axi_dram_rdata  (m_axi_dram_rdata),
      .m_axi_dram_rresp  (m_axi_dram_rresp),
      .m_axi_dram_rlast  (m_axi_dram_rlast),
      .m_axi_dram_rvalid (m_axi_dram_rvalid),
      .m_axi_dram_rready (m_axi_dram_rready),
      .spectrum          (spectrum),
      .sb1_token         (sb1_token),
      .tile_read         (tile_read),
      .series_write      (series_write),
      .sb1_done          (sb1_done),
      .sb2_token         (sb2_token),
      .window_read       (window_read),
      .sb2_done          (sb2_done),
      .count             (count_mem),
      .log               (log_mem),
      .fatal_error       (fatal_error)
  );

  pmt_sb1 u_sb1 (
      .clk         (clk),
      .reset       (reset),
      .token       (sb1_token),
      .tile_read   (tile_read),
      .series_write(series_write),
      .done        (sb1_done),
      .plan_table  (plan_table),
      .count       (count_sb1),
      .log         (log_sb1),
      .scrub       (scrub_sb1),
      .cleared     (sb1_cleared)
  );

  pmt_sb2 u_sb2 (
      .clk        (clk),
      .reset      (reset),
      .cfg_memory (cfg_memory),
      .token      (sb2_token),
      .window_read(window_read),
      .fine       (fine),
      .done       (sb2_done),
      .delay_table(delay_table),
      .count      (count_sb2),
      .log        (log_sb2),
      .scrub      (scrub_sb2),
      .busy       (stage2_busy),
      .cleared    (sb2_cleared)
  );

  // ---------------------------------------------------------------------------
  // Detection
  // ---------------------------------------------------------------------------
  pmt_box u_box (
      .clk       (clk),
      .reset     (reset),
      .cfg_search(cfg_search),
      .fine      (fine),
      .box       (box),
      .count     (count_box),
      .log       (log_box),
      .scrub     (scrub_box),
      .cleared   (box_cleared)
  );

  pmt_cnd u_cnd (
      .clk          (clk),
      .reset        (reset),
      .cfg_search   (cfg_search),
      .box          (box),
      .record       (records),
      .offer        (offers),
      .count        (count_cnd),
      .log          (log_cnd),
      .scrub        (scrub_cnd),
      .cleared      (cnd_cleared),
      .block_retired(block_retired),
      .retired_beam (retired_beam),
      .retired_bank (retired_bank)
  );

  // ---------------------------------------------------------------------------
  // Coincidence veto and trigger
  // ---------------------------------------------------------------------------
  if (ENABLE_COINCIDENCE) begin : g_coincidence
    pmt_coi u_coi (
        .clk                  (clk),
        .reset                (reset),
        .cfg_output           (cfg_output),
        .beam_lost            (rob_beam_lost),
        .beam_ahead           (rob_beam_ahead),
        .record_in            (records),
        .offer                (offers),
        .record_out           (output_records),
        .m_axis_trigger_tvalid(m_axis_trigger_tvalid),
        .m_axis_trigger_tready(m_axis_trigger_tready),
        .m_axis_trigger_tdata (m_axis_trigger_tdata),
        .m_axis_trigger_tlast (m_axis_trigger_tlast),
        .count                (count_coi),
        .log                  (log_coi),
        .log_dropped          (coi_log_dropped),
        .scrub                (scrub_coi)
    );
  end else begin : g_no_coincidence
    // Records pass straight to the host ring and the trigger port stays idle
    logic unused_status;

    assign unused_status           = ^{rob_beam_lost, rob_beam_ahead, scrub_coi.tick};
    assign output_records.valid    = records.valid;
    assign output_records.record   = records.record;
    assign records.ready           = output_records.ready;
    assign records.credit          = output_records.credit;
    assign offers.offer_ready      = 1'b1;
    assign m_axis_trigger_tvalid   = 1'b0;
    assign m_axis_trigger_tdata    = '0;
    assign m_axis_trigger_tlast    = 1'b0;
    assign count_coi.valid         = 1'b0;
    assign count_coi.counter       = '0;
    assign count_coi.beam          = '0;
    assign log_coi.valid           = 1'b0;
    assign log_coi.event_entry     = '0;
    assign scrub_coi.corrected     = '0;
    assign scrub_coi.uncorrectable = '0;
    assign output_records.chain    = records.chain;
    assign coi_log_dropped         = '0;
  end

  // ---------------------------------------------------------------------------
  // Output and registers
  // ---------------------------------------------------------------------------
  pmt_dma u_dma (
      .clk               (clk),
      .reset             (reset),
      .cfg_output        (cfg_output),
      .ring_consumer     (ring_consumer),
      .ring_producer     (ring_producer),
      .interrupt_request (dma_interrupt),
      .record            (output_records),
      .m_axi_host_awaddr (m_axi_host_awaddr),
      .m_axi_host_awlen  (m_axi_host_awlen),
      .m_axi_host_awsize (m_axi_host_awsize),
      .m_axi_host_awburst(m_axi_host_awburst),
      .m_axi_host_awvalid(m_axi_host_awvalid),
      .m_axi_host_awready(m_axi_host_awready),
      .m_axi_host_wdata  (m_axi_host_wdata),
      .m_axi_host_wstrb  (m_axi_host_wstrb),
      .m_axi_host_wlast  (m_axi_host_wlast),
      .m_axi_host_wvalid (m_axi_host_wvalid),
      .m_axi_host_wready (m_axi_host_wready),
      .m_axi_host_bresp  (m_axi_host_bresp),
      .m_axi_host_bvalid (m_axi_host_bvalid),
      .m_axi_host_bready (m_axi_host_bready),
      .count             (count_dma),
      .log               (log_dma)
  );

  pmt_csr #(
      .ENABLE_COINCIDENCE(ENABLE_COINCIDENCE),
      .ENABLE_ZERO_DM    (ENABLE_ZERO_DM)
  ) u_csr (
      .clk             (clk),
      .reset           (reset),
      .s_axil_awaddr   (s_axil_awaddr),
      .s_axil_awvalid  (s_axil_awvalid),
      .s_axil_awready  (s_axil_awready),
      .s_axil_wdata    (s_axil_wdata),
      .s_axil_wstrb    (s_axil_wstrb),
      .s_axil_wvalid   (s_axil_wvalid),
      .s_axil_wready   (s_axil_wready),
      .s_axil_bresp    (s_axil_bresp),
      .s_axil_bvalid   (s_axil_bvalid),
      .s_axil_bready   (s_axil_bready),
      .s_axil_araddr   (s_axil_araddr),
      .s_axil_arvalid  (s_axil_arvalid),
      .s_axil_arready  (s_axil_arready),
      .s_axil_rdata    (s_axil_rdata),
      .s_axil_rresp    (s_axil_rresp),
      .s_axil_rvalid   (s_axil_rvalid),
      .s_axil_rready   (s_axil_rready),
      .irq             (irq),
      .cfg_network     (cfg_network),
      .bindings        (bindings),
      .cfg_reorder     (cfg_reorder),
      .cfg_search      (cfg_search),
      .cfg_memory      (cfg_memory),
      .cfg_output      (cfg_output),
      .commit_pending  (commit_pending),
      .commit_block    (commit_block),
      .commit_new_epoch(commit_new_epoch),
      .current_bank    (current_bank),
      .commit_passed   (commit_passed),
      .block_retired   (block_retired),
      .retired_beam    (retired_beam),
      .retired_bank    (retired_bank),
      .slot_valid      (slot.valid),
      .slot_ready      (slot.ready),
      .slot_bank       (slot.token.bank),
      .spectrum_valid  (spectrum.valid),
      .spectrum_ready  (spectrum.ready),
      .spectrum_last   (spectrum.last),
      .spectrum_beam   (spectrum.beam),
      .spectrum_index  (spectrum.seq[SAMPLE_INDEX_W-1:0]),
      .spectrum_epoch  (spectrum.epoch_start),
      .spectrum_bank   (spectrum.bank),
      .plan_table      (plan_table),
      .delay_table     (delay_table),
      .count_ing       (count_ing),
      .count_rob       (count_rob),
      .count_nrm       (count_nrm),
      .count_mem       (count_mem),
      .count_sb1       (count_sb1),
      .count_sb2       (count_sb2),
      .count_box       (count_box),
      .count_cnd       (count_cnd),
      .count_coi       (count_coi),
      .count_dma       (count_dma),
      .log_ing         (log_ing),
      .log_rob         (log_rob),
      .log_nrm         (log_nrm),
      .log_mem         (log_mem),
      .log_sb1         (log_sb1),
      .log_sb2         (log_sb2),
      .log_box         (log_box),
      .log_cnd         (log_cnd),
      .log_coi         (log_coi),
      .log_dma         (log_dma),
      .scrub_nrm       (scrub_nrm),
      .scrub_rob       (scrub_rob),
      .scrub_sb1       (scrub_sb1),
      .scrub_sb2       (scrub_sb2),
      .scrub_box       (scrub_box),
      .scrub_cnd       (scrub_cnd),
      .scrub_coi       (scrub_coi),
      .coi_log_dropped (coi_log_dropped),
      .rams_cleared    (rams_cleared),
      .fatal_error     (fatal_error),
      .stage2_busy     (stage2_busy),
      .dma_interrupt   (dma_interrupt),
      .ring_producer   (ring_producer),
      .ring_consumer   (ring_consumer)
  );

endmodule
