// =============================================================================
// pmt_mem_events.sv : counter increments and error-log merge
// =============================================================================

// Occupancy outputs of the FIFOs that need none are left open
/* verilator lint_off PINCONNECTEMPTY */

module pmt_mem_events
  import pmt_pkg::*;
  import pmt_mem_pkg::*;
#(
    parameter int SOURCES = 4
) (
    input  logic       clk,
    input  logic       reset,
    input  logic       source_valid[SOURCES],
    output logic       source_ready[SOURCES],
    input  mem_event_t source_event[SOURCES],

    pmt_count_if.source count,
    pmt_log_if.source   log
);

  localparam int LOG_DEPTH = 4;

  logic       [SOURCES-1:0] request;
  logic       [SOURCES-1:0] grant;
  logic                     any_request;
  mem_event_t               selected;
  logic       [        7:0] lost_pending;
  logic                     log_push;
  logic                     log_in_ready;
  logic                     lost_now;
  logic                     send_lost;
  log_event_t               log_entry;

  always_comb begin
    for (int index = 0; index < SOURCES; index++) begin
      request[index] = source_valid[index];
    end
  end

  assign any_request = request != '0;

  pmt_rr_arb #(
      .N(SOURCES)
  ) u_arbiter (
      .clk    (clk),
      .reset  (reset),
      .request(request),
      .accept (any_request),
      .grant  (grant)
  );

  always_comb begin
    selected = make_event(1'b0, 1'b0, 8'd0, '0, 32'd0);
    for (int index = 0; index < SOURCES; index++) begin
      source_ready[index] = grant[index];
      if (grant[index]) begin
        selected = source_event[index];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Counter increments, one per cycle
  // ---------------------------------------------------------------------------
  // LOG_LOST goes out in a cycle without another increment
  assign log_push  = any_request && selected.log;
  assign lost_now  = log_push && !log_in_ready;
  assign send_lost = !(any_request && selected.count) && lost_pending != '0;

  always_ff @(posedge clk) begin
    if (reset) begin
      count.valid <= 1'b0;
      count.counter <= '0;
      count.beam <= '0;
      lost_pending <= '0;
    end else begin
      count.valid <= (any_request && selected.count) || send_lost;
      if (any_request && selected.count) begin
        count.counter <= selected.code;
        count.beam    <= selected.beam;
      end else begin
        count.counter <= MEM_LOG_LOST;
        count.beam    <= '0;
      end
      if (lost_now && lost_pending != '1) begin
        lost_pending <= lost_pending + 8'd1 - 8'(send_lost);
      end else if (send_lost && !lost_now) begin
        lost_pending <= lost_pending - 8'd1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Error log
  // ---------------------------------------------------------------------------
  assign log_entry.unit = UNIT_MEM;
  assign log_entry.code = selected.code;
  assign log_entry.beam = 8'(selected.beam);
  assign log_entry.info = selected.info;

  pmt_sync_fifo #(
      .WIDTH($bits(log_event_t)),
      .DEPTH(LOG_DEPTH)
  ) u_log (
      .clk      (clk),
      .reset    (reset),
      .in_valid (log_push),
      .in_ready (log_in_ready),
      .in_data  (log_entry),
      .out_valid(log.valid),
      .out_ready(log.ready),
      .out_data (log.event_entry),
      // Room is checked by in_ready
      .count    ()
  );

endmodule
