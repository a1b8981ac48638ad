// =============================================================================
// pmt_dma_checker.sv : host write channel rules and ring invariants
// =============================================================================

module pmt_dma_checker #(
    parameter int OUTSTANDING_W = 4,
    parameter int MAX_OUTSTANDING = 8,
    parameter int RECORD_FIFO_DEPTH = 16,
    parameter int EVENT_QUEUE_DEPTH = 16,
    parameter int LOG_QUEUE_DEPTH = 4,
    localparam int RECORD_COUNT_W = $clog2(RECORD_FIFO_DEPTH + 1),
    localparam int QUEUE_COUNT_W = $clog2(EVENT_QUEUE_DEPTH + 1),
    localparam int LOG_COUNT_W = $clog2(LOG_QUEUE_DEPTH + 1)
) (
    input logic                      clk,
    input logic                      reset,
    input logic                      record_valid,
    input logic                      record_ready,
    input logic [               1:0] record_credit,
    input logic [              63:0] awaddr,
    input logic [               7:0] awlen,
    input logic                      awvalid,
    input logic                      awready,
    input logic [             127:0] wdata,
    input logic                      wlast,
    input logic                      wvalid,
    input logic                      wready,
    input logic                      bvalid,
    input logic                      bready,
    input logic [ OUTSTANDING_W-1:0] outstanding_count,
    input logic                      outstanding_valid,
    input logic [RECORD_COUNT_W-1:0] record_count,
    input logic [ QUEUE_COUNT_W-1:0] queue_count      [3],
    input logic [   LOG_COUNT_W-1:0] log_queue_count,
    input logic                      log_push,
    input logic                      log_queue_ready,
    input logic [              31:0] ring_entries,
    input logic [              31:0] ring_producer,
    input logic [              31:0] issue_index
);

  // ---------------------------------------------------------------------------
  // Record port never stalls
  // ---------------------------------------------------------------------------
  // ready follows reset one cycle later
  ready_closed_in_reset :
  assert property (@(posedge clk) reset |=> !record_ready);

  ready_outside_reset :
  assert property (@(posedge clk) disable iff (reset) !$past(reset) |-> record_ready);

  // ---------------------------------------------------------------------------
  // Credits
  // ---------------------------------------------------------------------------
  // Every record taken returns exactly one credit, when it leaves the FIFO or
  // at once when it is dropped at the input
  logic [RECORD_COUNT_W+1:0] owed;

  always_ff @(posedge clk) begin
    if (reset) begin
      owed <= '0;
    end else begin
      owed <= owed + (RECORD_COUNT_W + 2)'(record_valid && record_ready) -
          (RECORD_COUNT_W + 2)'(record_credit);
    end
  end

  credit_closed_in_reset :
  assert property (@(posedge clk) reset |=> record_credit == '0);

  credit_once_per_record :
  assert property (@(posedge clk) disable iff (reset)
                   32'(owed) == 32'(record_count) + 32'(record_credit));

  // ---------------------------------------------------------------------------
  // AXI4 write channels
  // ---------------------------------------------------------------------------
  address_held :
  assert property (@(posedge clk) disable iff (reset) awvalid && !awready |=> awvalid && $stable(
      awaddr
  ));

  data_held :
  assert property (@(posedge clk) disable iff (reset) wvalid && !wready |=> wvalid && $stable(
      wdata
  ) && $stable(
      wlast
  ));

  two_beats_in_one_entry :
  assert property (@(posedge clk) disable iff (reset)
                   awvalid |-> awlen == 8'd1 && awaddr[4:0] == 5'h0);

  response_expected :
  assert property (@(posedge clk) disable iff (reset) bvalid && bready |-> outstanding_valid);

  // ---------------------------------------------------------------------------
  // Queues
  // ---------------------------------------------------------------------------
  record_fifo_bounded :
  assert property (@(posedge clk) disable iff (reset) int'(record_count) <= RECORD_FIFO_DEPTH);

  for (genvar queue = 0; queue < 3; queue++) begin : g_queue
    event_queue_bounded :
    assert property (@(posedge clk) disable iff (reset) int'(queue_count[queue]) <= EVENT_QUEUE_DEPTH);
  end

  log_queue_bounded :
  assert property (@(posedge clk) disable iff (reset) int'(log_queue_count) <= LOG_QUEUE_DEPTH);

  log_entry_dropped :
  cover property (@(posedge clk) disable iff (reset) log_push && !log_queue_ready);

  outstanding_bounded :
  assert property (@(posedge clk) disable iff (reset) int'(outstanding_count) <= MAX_OUTSTANDING);

  // ---------------------------------------------------------------------------
  // Ring indices stay inside the ring
  // ---------------------------------------------------------------------------
  producer_in_ring :
  assert property (@(posedge clk) disable iff (reset) ring_entries != 32'h0 && $stable(
      ring_entries
  ) |-> ring_producer < ring_entries);

  issue_in_ring :
  assert property (@(posedge clk) disable iff (reset) ring_entries != 32'h0 && $stable(
      ring_entries
  ) |-> issue_index < ring_entries);

endmodule
