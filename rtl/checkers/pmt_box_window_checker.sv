// =============================================================================
// pmt_box_window_checker.sv : trial copy streams of the widest boxes
// =============================================================================

module pmt_box_window_checker (
    input logic clk,
    input logic reset,
    input logic word_start,
    input logic stream_ready,
    input logic fresh,
    input logic fresh_newer,
    input logic next_valid  [2]
);

  word_ready_at_use :
  assert property (@(posedge clk) disable iff (reset) word_start |-> stream_ready);

  word_not_overwritten :
  assert property (@(posedge clk) disable iff (reset) fresh |-> !next_valid[fresh_newer]);

endmodule
