// =============================================================================
// dma_formal.sv : record input and credits of the host DMA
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

  // The solver's source keeps the credit count of pmt_coi and may also send
  // without credit, as pmt_coi does when its queues are short or the wait ends
  logic signed [6:0] credits;

  always_ff @(posedge clk) begin
    if (reset) begin
      credits <= 7'(RECORD_CREDITS);
    end else begin
      credits <= credits - 7'(record.valid && record.ready) + 7'(record.credit);
    end
  end

  // Free room less the credits on their way back, so never more than the room
  credits_match_room :
  assert property (@(posedge clk) disable iff (reset)
                   int'(credits) == RECORD_CREDITS - int'(u_dma.record_count) - int'(record.credit));

  credited_record_taken :
  assert property (@(posedge clk) disable iff (reset)
                   !(record.valid && record.ready && credits > 0) || !u_dma.input_drop);

endmodule
