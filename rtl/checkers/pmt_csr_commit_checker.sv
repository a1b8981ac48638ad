// =============================================================================
// pmt_csr_commit_checker.sv : bank lock counts of the register block
// =============================================================================

module pmt_csr_commit_checker #(
    parameter int IN_FLIGHT_W = 16
) (
    input logic                   clk,
    input logic                   reset,
    input logic [IN_FLIGHT_W-1:0] in_flight     [2],
    input logic                   commit_pending,
    input logic                   bank_locked
);

  // ---------------------------------------------------------------------------
  // In-flight counts
  // ---------------------------------------------------------------------------
  // A retirement or merge without its slot would wrap a count past zero, which
  // the top bit shows long before any real pipeline could fill it
  bank0_count_never_wraps :
  assert property (@(posedge clk) disable iff (reset) !in_flight[0][IN_FLIGHT_W-1]);

  bank1_count_never_wraps :
  assert property (@(posedge clk) disable iff (reset) !in_flight[1][IN_FLIGHT_W-1]);

  // ---------------------------------------------------------------------------
  // Lock
  // ---------------------------------------------------------------------------
  locked_while_pending :
  assert property (@(posedge clk) disable iff (reset) commit_pending |-> bank_locked);

endmodule
