// =============================================================================
// pmt_sb_events_checker.sv : no counter increment lost or misplaced
// =============================================================================

module pmt_sb_events_checker #(
    parameter int                  COUNTERS = 9,
    parameter logic [COUNTERS-1:0] PER_BEAM = '1
) (
    input logic                                       clk,
    input logic                                       reset,
    input logic           [             COUNTERS-1:0] lost,
    input logic                                       count_valid,
    input logic           [pmt_pkg::COUNTER_ID_W-1:0] count_counter,
    input pmt_pkg::beam_t                             count_beam
);

  localparam int INDEX_W = (COUNTERS > 1) ? $clog2(COUNTERS) : 1;

  logic known;
  logic shared;

  assign known  = count_counter < pmt_pkg::COUNTER_ID_W'(COUNTERS);
  assign shared = known && !PER_BEAM[count_counter[INDEX_W-1:0]];

  // A full run, or a third beam while two runs wait, would drop the increment
  no_increment_lost :
  assert property (@(posedge clk) disable iff (reset) lost == '0);

  known_counter :
  assert property (@(posedge clk) disable iff (reset) count_valid |-> known);

  shared_on_beam_0 :
  assert property (@(posedge clk) disable iff (reset) count_valid && shared |-> count_beam == '0);

endmodule
