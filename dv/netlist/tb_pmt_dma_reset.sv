// =============================================================================
// tb_pmt_dma_reset.sv : pmt_dma netlist leaving reset from X
// =============================================================================

`timescale 1ns / 1ps

module tb_pmt_dma_reset;

  localparam int RESET_CYCLES = 16;
  localparam int WATCH_CYCLES = 512;

  logic         clk = 1'b0;
  logic         reset = 1'b1;

  logic         record_ready;
  logic [  1:0] record_credit;
  logic         count_valid;
  logic         log_valid;
  logic [ 31:0] ring_producer;
  logic         interrupt_request;
  logic [ 63:0] awaddr;
  logic [  7:0] awlen;
  logic [  2:0] awsize;
  logic [  1:0] awburst;
  logic         awvalid;
  logic [127:0] wdata;
  logic [ 15:0] wstrb;
  logic         wlast;
  logic         wvalid;
  logic         bready;
  logic [  7:0] count_counter;
  logic [  1:0] count_beam;
  logic [ 51:0] log_entry;

  always #1.25 clk = ~clk;

  // Every input is driven and idle, so only the flops start unknown
  pmt_dma_netlist u_dut (
      .clk                (clk),
      .reset              (reset),
      .\record.valid      (1'b0),
      .\record.record     (256'd0),
      .\record.chain      (16'd0),
      .\record.ready      (record_ready),
      .\record.credit     (record_credit),
      .\count.valid       (count_valid),
      .\count.counter     (count_counter),
      .\count.beam        (count_beam),
      .\log.valid         (log_valid),
      .\log.event_entry   (log_entry),
      .\log.ready         (1'b1),
      .cfg_output         ('0),
      .ring_consumer      (32'd0),
      .ring_producer      (ring_producer),
      .interrupt_request  (interrupt_request),
      .m_axi_host_awaddr  (awaddr),
      .m_axi_host_awlen   (awlen),
      .m_axi_host_awsize  (awsize),
      .m_axi_host_awburst (awburst),
      .m_axi_host_awvalid (awvalid),
      .m_axi_host_awready (1'b1),
      .m_axi_host_wdata   (wdata),
      .m_axi_host_wstrb   (wstrb),
      .m_axi_host_wlast   (wlast),
      .m_axi_host_wvalid  (wvalid),
      .m_axi_host_wready  (1'b1),
      .m_axi_host_bresp   (2'd0),
      .m_axi_host_bvalid  (1'b0),
      .m_axi_host_bready  (bready)
  );

  // Control outputs
  wire [40:0] control = {
    record_ready,
    record_credit,
    count_valid,
    log_valid,
    interrupt_request,
    awvalid,
    wvalid,
    wlast,
    bready,
    ring_producer
  };

  task automatic show_unknown();
    $display("  control outputs: %b", control);
  endtask

  task automatic release_reset();
    reset <= 1'b0;
  endtask

  `include "pmt_reset_watch.svh"

endmodule
