// =============================================================================
// pmt_box_report_checker.sv : no lost counter increment or log entry
// =============================================================================

module pmt_box_report_checker #(
    parameter int COUNTERS = 4
) (
    input logic clk,
    input logic reset,
    input logic history_lost,
    input logic statistics_lost,
    input logic log_room_now,
    input logic count_event    [COUNTERS],
    input logic pending        [COUNTERS],
    input logic drain          [COUNTERS]
);

  log_finds_room :
  assert property (@(posedge clk) disable iff (reset) history_lost || statistics_lost |-> log_room_now);

  for (genvar i = 0; i < COUNTERS; i++) begin : g_counter
    counter_not_overwritten :
    assert property (@(posedge clk) disable iff (reset) count_event[i] |-> !pending[i] || drain[i]);
  end

endmodule
