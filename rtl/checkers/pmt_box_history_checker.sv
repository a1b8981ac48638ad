// =============================================================================
// pmt_box_history_checker.sv : memory access rules of the boxcar history
// =============================================================================

module pmt_box_history_checker #(
    parameter int HISTORY_ADDR_W = 13,
    parameter int STATISTICS_ADDR_W = 9
) (
    input logic                         clk,
    input logic                         reset,
    input logic                         start,
    input logic                         busy,
    input logic                         ready,
    input logic                         release_trial,
    input logic                         history_read,
    input logic [   HISTORY_ADDR_W-1:0] history_read_address,
    input logic                         history_write,
    input logic [   HISTORY_ADDR_W-1:0] history_write_address,
    input logic                         statistics_read,
    input logic [STATISTICS_ADDR_W-1:0] statistics_read_address,
    input logic                         statistics_write,
    input logic [STATISTICS_ADDR_W-1:0] statistics_write_address
);

  // A new prefetch starts only into a free buffer
  start_when_free :
  assert property (@(posedge clk) disable iff (reset) start |-> !busy && (!ready || release_trial));

  release_when_ready :
  assert property (@(posedge clk) disable iff (reset) release_trial |-> ready);

  // Reads of the next trial never meet writes of the current one
  history_no_collision :
  assert property (@(posedge clk) disable iff (reset)
                   history_read && history_write |-> history_read_address != history_write_address);

  statistics_no_collision :
  assert property (@(posedge clk) disable iff (reset)
                   statistics_read && statistics_write |->
                   statistics_read_address != statistics_write_address);

endmodule
