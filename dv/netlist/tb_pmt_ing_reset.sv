// =============================================================================
// tb_pmt_ing_reset.sv : pmt_ing netlist leaving reset from X
// =============================================================================

`timescale 1ns / 1ps

module tb_pmt_ing_reset;

  localparam int RESET_CYCLES = 16;
  localparam int WATCH_CYCLES = 512;

  logic        clk = 1'b0;
  logic        reset = 1'b1;
  logic        mac_clk = 1'b0;
  logic        mac_reset = 1'b1;
  logic        s_axis_mac_tready;
  logic [ 1:0] pkt_beam;
  logic        pkt_channel_block;
  logic        pkt_done;
  logic        pkt_good;
  logic [31:0] pkt_seq;
  logic        pkt_start;
  logic [63:0] pkt_word;
  logic        pkt_word_valid;
  logic [ 1:0] count_beam;
  logic [ 7:0] count_counter;
  logic        count_valid;
  logic [51:0] log_event_entry;
  logic        log_valid;

  always #1.25 clk = ~clk;
  always #1.28 mac_clk = ~mac_clk;

  // Every input is driven and idle, so only the flops start unknown
  pmt_ing_netlist u_dut (
      .mac_clk            (mac_clk),
      .mac_reset          (mac_reset),
      .s_axis_mac_tvalid  (1'b0),
      .s_axis_mac_tready  (s_axis_mac_tready),
      .s_axis_mac_tdata   ('0),
      .s_axis_mac_tkeep   ('0),
      .s_axis_mac_tlast   (1'b0),
      .s_axis_mac_tuser   (1'b0),
      .clk                (clk),
      .reset              (reset),
      .cfg_network        ('0),
      .bindings           ('0),
      .\pkt.beam          (pkt_beam),
      .\pkt.channel_block (pkt_channel_block),
      .\pkt.done          (pkt_done),
      .\pkt.good          (pkt_good),
      .\pkt.seq           (pkt_seq),
      .\pkt.start         (pkt_start),
      .\pkt.word          (pkt_word),
      .\pkt.word_valid    (pkt_word_valid),
      .\count.beam        (count_beam),
      .\count.counter     (count_counter),
      .\count.valid       (count_valid),
      .\log.event_entry   (log_event_entry),
      .\log.ready         (1'b1),
      .\log.valid         (log_valid)
  );

  // Control outputs: handshakes, strobes and status, not the fields that a valid qualifies
  wire [6:0] control = {
    s_axis_mac_tready, pkt_done, pkt_good, pkt_start, pkt_word_valid, count_valid, log_valid
  };

  task automatic show_unknown();
    if ((^s_axis_mac_tready) === 1'bx)
      $display("  s_axis_mac_tready unknown: %b", s_axis_mac_tready);
    if ((^pkt_done) === 1'bx) $display("  pkt.done unknown: %b", pkt_done);
    if ((^pkt_good) === 1'bx) $display("  pkt.good unknown: %b", pkt_good);
    if ((^pkt_start) === 1'bx) $display("  pkt.start unknown: %b", pkt_start);
    if ((^pkt_word_valid) === 1'bx) $display("  pkt.word_valid unknown: %b", pkt_word_valid);
    if ((^count_valid) === 1'bx) $display("  count.valid unknown: %b", count_valid);
    if ((^log_valid) === 1'bx) $display("  log.valid unknown: %b", log_valid);
  endtask

  task automatic release_reset();
    reset <= 1'b0;
    mac_reset <= 1'b0;
  endtask

  `include "pmt_reset_watch.svh"

endmodule
