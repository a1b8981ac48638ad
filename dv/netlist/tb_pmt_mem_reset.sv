// =============================================================================
// tb_pmt_mem_reset.sv : pmt_mem netlist leaving reset from X
// =============================================================================

`timescale 1ns / 1ps

module tb_pmt_mem_reset;

  localparam int RESET_CYCLES = 16;
  localparam int WATCH_CYCLES = 512;

  logic         clk = 1'b0;
  logic         reset = 1'b1;
  logic [  1:0] m_axi_dram_awid;
  logic [ 39:0] m_axi_dram_awaddr;
  logic [  7:0] m_axi_dram_awlen;
  logic [  2:0] m_axi_dram_awsize;
  logic [  1:0] m_axi_dram_awburst;
  logic         m_axi_dram_awvalid;
  logic [255:0] m_axi_dram_wdata;
  logic [ 31:0] m_axi_dram_wstrb;
  logic         m_axi_dram_wlast;
  logic         m_axi_dram_wvalid;
  logic         m_axi_dram_bready;
  logic [  1:0] m_axi_dram_arid;
  logic [ 39:0] m_axi_dram_araddr;
  logic [  7:0] m_axi_dram_arlen;
  logic [  2:0] m_axi_dram_arsize;
  logic [  1:0] m_axi_dram_arburst;
  logic         m_axi_dram_arvalid;
  logic         m_axi_dram_rready;
  logic         spectrum_ready;
  logic [ 30:0] sb1_token_token;
  logic         sb1_token_valid;
  logic         tile_read_req_ready;
  logic [255:0] tile_read_rsp_data;
  logic         tile_read_rsp_invalid;
  logic         tile_read_rsp_last;
  logic         tile_read_rsp_valid;
  logic         series_write_ready;
  logic         sb1_done_ready;
  logic [ 30:0] sb2_token_token;
  logic         sb2_token_valid;
  logic         window_read_req_ready;
  logic [255:0] window_read_rsp_data;
  logic         window_read_rsp_invalid;
  logic         window_read_rsp_last;
  logic [  7:0] window_read_rsp_tag;
  logic         window_read_rsp_valid;
  logic         sb2_done_ready;
  logic [  1:0] count_beam;
  logic [  7:0] count_counter;
  logic         count_valid;
  logic [ 51:0] log_event_entry;
  logic         log_valid;
  logic         fatal_error;

  always #1.25 clk = ~clk;

  // Every input is driven and idle, so only the flops start unknown
  pmt_mem_netlist u_dut (
      .clk                        (clk),
      .reset                      (reset),
      .cfg_memory                 ('0),
      .m_axi_dram_awid            (m_axi_dram_awid),
      .m_axi_dram_awaddr          (m_axi_dram_awaddr),
      .m_axi_dram_awlen           (m_axi_dram_awlen),
      .m_axi_dram_awsize          (m_axi_dram_awsize),
      .m_axi_dram_awburst         (m_axi_dram_awburst),
      .m_axi_dram_awvalid         (m_axi_dram_awvalid),
      .m_axi_dram_awready         (1'b1),
      .m_axi_dram_wdata           (m_axi_dram_wdata),
      .m_axi_dram_wstrb           (m_axi_dram_wstrb),
      .m_axi_dram_wlast           (m_axi_dram_wlast),
      .m_axi_dram_wvalid          (m_axi_dram_wvalid),
      .m_axi_dram_wready          (1'b1),
      .m_axi_dram_bid             ('0),
      .m_axi_dram_bresp           ('0),
      .m_axi_dram_bvalid          (1'b0),
      .m_axi_dram_bready          (m_axi_dram_bready),
      .m_axi_dram_arid            (m_axi_dram_arid),
      .m_axi_dram_araddr          (m_axi_dram_araddr),
      .m_axi_dram_arlen           (m_axi_dram_arlen),
      .m_axi_dram_arsize          (m_axi_dram_arsize),
      .m_axi_dram_arburst         (m_axi_dram_arburst),
      .m_axi_dram_arvalid         (m_axi_dram_arvalid),
      .m_axi_dram_arready         (1'b1),
      .m_axi_dram_rid             ('0),
      .m_axi_dram_rdata           ('0),
      .m_axi_dram_rresp           ('0),
      .m_axi_dram_rlast           (1'b0),
      .m_axi_dram_rvalid          (1'b0),
      .m_axi_dram_rready          (m_axi_dram_rready),
      .\spectrum.bank             (1'b0),
      .\spectrum.beam             ('0),
      .\spectrum.data             ('0),
      .\spectrum.epoch_start      (1'b0),
      .\spectrum.invalid          (1'b0),
      .\spectrum.last             (1'b0),
      .\spectrum.ready            (spectrum_ready),
      .\spectrum.seq              ('0),
      .\spectrum.valid            (1'b0),
      .\sb1_token.ready           (1'b1),
      .\sb1_token.token           (sb1_token_token),
      .\sb1_token.valid           (sb1_token_valid),
      .\tile_read.req_beam        ('0),
      .\tile_read.req_ready       (tile_read_req_ready),
      .\tile_read.req_seq         ('0),
      .\tile_read.req_tile        (1'b0),
      .\tile_read.req_valid       (1'b0),
      .\tile_read.rsp_data        (tile_read_rsp_data),
      .\tile_read.rsp_invalid     (tile_read_rsp_invalid),
      .\tile_read.rsp_last        (tile_read_rsp_last),
      .\tile_read.rsp_valid       (tile_read_rsp_valid),
      .\series_write.beam         ('0),
      .\series_write.block        ('0),
      .\series_write.data         ('0),
      .\series_write.last         (1'b0),
      .\series_write.ready        (series_write_ready),
      .\series_write.subband      ('0),
      .\series_write.trial        ('0),
      .\series_write.valid        (1'b0),
      .\sb1_done.ready            (sb1_done_ready),
      .\sb1_done.token            ('0),
      .\sb1_done.valid            (1'b0),
      .\sb2_token.ready           (1'b1),
      .\sb2_token.token           (sb2_token_token),
      .\sb2_token.valid           (sb2_token_valid),
      .\window_read.req_beam      ('0),
      .\window_read.req_beats     ('0),
      .\window_read.req_first_seq ('0),
      .\window_read.req_ready     (window_read_req_ready),
      .\window_read.req_subband   ('0),
      .\window_read.req_tag       ('0),
      .\window_read.req_trial     ('0),
      .\window_read.req_valid     (1'b0),
      .\window_read.rsp_data      (window_read_rsp_data),
      .\window_read.rsp_invalid   (window_read_rsp_invalid),
      .\window_read.rsp_last      (window_read_rsp_last),
      .\window_read.rsp_tag       (window_read_rsp_tag),
      .\window_read.rsp_valid     (window_read_rsp_valid),
      .\sb2_done.ready            (sb2_done_ready),
      .\sb2_done.token            ('0),
      .\sb2_done.valid            (1'b0),
      .\count.beam                (count_beam),
      .\count.counter             (count_counter),
      .\count.valid               (count_valid),
      .\log.event_entry           (log_event_entry),
      .\log.ready                 (1'b1),
      .\log.valid                 (log_valid),
      .fatal_error                (fatal_error)
  );

  // Control outputs: handshakes, strobes and status, not the fields that a valid qualifies
  wire [17:0] control = {
    m_axi_dram_awvalid,
    m_axi_dram_wvalid,
    m_axi_dram_bready,
    m_axi_dram_arvalid,
    m_axi_dram_rready,
    spectrum_ready,
    sb1_token_valid,
    tile_read_req_ready,
    tile_read_rsp_valid,
    series_write_ready,
    sb1_done_ready,
    sb2_token_valid,
    window_read_req_ready,
    window_read_rsp_valid,
    sb2_done_ready,
    count_valid,
    log_valid,
    fatal_error
  };

  task automatic show_unknown();
    if ((^m_axi_dram_awvalid) === 1'bx)
      $display("  m_axi_dram_awvalid unknown: %b", m_axi_dram_awvalid);
    if ((^m_axi_dram_wvalid) === 1'bx)
      $display("  m_axi_dram_wvalid unknown: %b", m_axi_dram_wvalid);
    if ((^m_axi_dram_bready) === 1'bx)
      $display("  m_axi_dram_bready unknown: %b", m_axi_dram_bready);
    if ((^m_axi_dram_arvalid) === 1'bx)
      $display("  m_axi_dram_arvalid unknown: %b", m_axi_dram_arvalid);
    if ((^m_axi_dram_rready) === 1'bx)
      $display("  m_axi_dram_rready unknown: %b", m_axi_dram_rready);
    if ((^spectrum_ready) === 1'bx) $display("  spectrum.ready unknown: %b", spectrum_ready);
    if ((^sb1_token_valid) === 1'bx) $display("  sb1_token.valid unknown: %b", sb1_token_valid);
    if ((^tile_read_req_ready) === 1'bx)
      $display("  tile_read.req_ready unknown: %b", tile_read_req_ready);
    if ((^tile_read_rsp_valid) === 1'bx)
      $display("  tile_read.rsp_valid unknown: %b", tile_read_rsp_valid);
    if ((^series_write_ready) === 1'bx)
      $display("  series_write.ready unknown: %b", series_write_ready);
    if ((^sb1_done_ready) === 1'bx) $display("  sb1_done.ready unknown: %b", sb1_done_ready);
    if ((^sb2_token_valid) === 1'bx) $display("  sb2_token.valid unknown: %b", sb2_token_valid);
    if ((^window_read_req_ready) === 1'bx)
      $display("  window_read.req_ready unknown: %b", window_read_req_ready);
    if ((^window_read_rsp_valid) === 1'bx)
      $display("  window_read.rsp_valid unknown: %b", window_read_rsp_valid);
    if ((^sb2_done_ready) === 1'bx) $display("  sb2_done.ready unknown: %b", sb2_done_ready);
    if ((^count_valid) === 1'bx) $display("  count.valid unknown: %b", count_valid);
    if ((^log_valid) === 1'bx) $display("  log.valid unknown: %b", log_valid);
    if ((^fatal_error) === 1'bx) $display("  fatal_error unknown: %b", fatal_error);
  endtask

  task automatic release_reset();
    reset <= 1'b0;
  endtask

  `include "pmt_reset_watch.svh"

endmodule
