// =============================================================================
// dma_formal.sv : record input of the host DMA against a free host port
// =============================================================================

module dma_formal
  import pmt_pkg::*;
(
    input logic               clk,
    input logic               reset,
    input cfg_output_t        cfg_output,
    input logic        [31:0] ring_consumer,
    input logic               record_valid,
    input record_t            record_data,
    input logic               awready,
    input logic               wready,
    input logic        [ 1:0] bresp,
    input logic               bvalid,
    input logic               log_ready
);

  // The solver starts from reset
  logic started = 1'b0;

  always_ff @(posedge clk) started <= 1'b1;

  always_comb begin
    if (!started) assume (reset);
  end

  pmt_record_if record ();
  pmt_count_if count ();
  pmt_log_if log ();

  assign record.valid  = record_valid;
  assign record.record = record_data;
  assign log.ready     = log_ready;

  // Host write channel outputs are left to the solver
  /* verilator lint_off UNUSEDSIGNAL */
  logic [           31:0] ring_producer;
  logic                   interrupt_request;
  logic [HOST_ADDR_W-1:0] awaddr;
  logic [            7:0] awlen;
  logic [            2:0] awsize;
  logic [            1:0] awburst;
  logic                   awvalid;
  logic [HOST_DATA_W-1:0] wdata;
  logic [           15:0] wstrb;
  logic                   wlast;
  logic                   wvalid;
  logic                   bready;
  /* verilator lint_on UNUSEDSIGNAL */

  pmt_dma u_dma (
      .clk               (clk),
      .reset             (reset),
      .cfg_output        (cfg_output),
      .ring_consumer     (ring_consumer),
      .ring_producer     (ring_producer),
      .interrupt_request (interrupt_request),
      .record            (record.sink),
      .m_axi_host_awaddr (awaddr),
      .m_axi_host_awlen  (awlen),
      .m_axi_host_awsize (awsize),
      .m_axi_host_awburst(awburst),
      .m_axi_host_awvalid(awvalid),
      .m_axi_host_awready(awready),
      .m_axi_host_wdata  (wdata),
      .m_axi_host_wstrb  (wstrb),
      .m_axi_host_wlast  (wlast),
      .m_axi_host_wvalid (wvalid),
      .m_axi_host_wready (wready),
      .m_axi_host_bresp  (bresp),
      .m_axi_host_bvalid (bvalid),
      .m_axi_host_bready (bready),
      .count             (count.source),
      .log               (log.source)
  );

  // pmt_dma registers its reset input, so ready follows reset one cycle later
  logic reset_held = 1'b1;

  always_ff @(posedge clk) reset_held <= reset;

  record_always_ready :
  assert property (@(posedge clk) disable iff (reset_held) record.ready);

endmodule
