// =============================================================================
// pmt_dma_netlist.sv : pmt_dma ports around its netlist
// =============================================================================

module pmt_dma
  import pmt_pkg::*;
(
    input  logic                                 clk,
    input  logic                                 reset,
    input  cfg_output_t                          cfg_output,
    input  logic               [           31:0] ring_consumer,
    output logic               [           31:0] ring_producer,
    output logic                                 interrupt_request,
           pmt_record_if.sink                    record,
    output logic               [HOST_ADDR_W-1:0] m_axi_host_awaddr,
    output logic               [            7:0] m_axi_host_awlen,
    output logic               [            2:0] m_axi_host_awsize,
    output logic               [            1:0] m_axi_host_awburst,
    output logic                                 m_axi_host_awvalid,
    input  logic                                 m_axi_host_awready,
    output logic               [HOST_DATA_W-1:0] m_axi_host_wdata,
    output logic               [           15:0] m_axi_host_wstrb,
    output logic                                 m_axi_host_wlast,
    output logic                                 m_axi_host_wvalid,
    input  logic                                 m_axi_host_wready,
    input  logic               [            1:0] m_axi_host_bresp,
    input  logic                                 m_axi_host_bvalid,
    output logic                                 m_axi_host_bready,
           pmt_count_if.source                   count,
           pmt_log_if.source                     log
);

  // Interface ports of the netlist are flattened to interface.signal names
  pmt_dma_netlist u_netlist (
      .clk                (clk),
      .reset              (reset),
      .\record.valid      (record.valid),
      .\record.record     (record.record),
      .\record.chain      (record.chain),
      .\record.ready      (record.ready),
      .\record.credit     (record.credit),
      .\count.valid       (count.valid),
      .\count.counter     (count.counter),
      .\count.beam        (count.beam),
      .\log.valid         (log.valid),
      .\log.event_entry   (log.event_entry),
      .\log.ready         (log.ready),
      .cfg_output         (cfg_output),
      .ring_consumer      (ring_consumer),
      .ring_producer      (ring_producer),
      .interrupt_request  (interrupt_request),
      .m_axi_host_awaddr  (m_axi_host_awaddr),
      .m_axi_host_awlen   (m_axi_host_awlen),
      .m_axi_host_awsize  (m_axi_host_awsize),
      .m_axi_host_awburst (m_axi_host_awburst),
      .m_axi_host_awvalid (m_axi_host_awvalid),
      .m_axi_host_awready (m_axi_host_awready),
      .m_axi_host_wdata   (m_axi_host_wdata),
      .m_axi_host_wstrb   (m_axi_host_wstrb),
      .m_axi_host_wlast   (m_axi_host_wlast),
      .m_axi_host_wvalid  (m_axi_host_wvalid),
      .m_axi_host_wready  (m_axi_host_wready),
      .m_axi_host_bresp   (m_axi_host_bresp),
      .m_axi_host_bvalid  (m_axi_host_bvalid),
      .m_axi_host_bready  (m_axi_host_bready)
  );

endmodule
