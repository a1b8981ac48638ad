// =============================================================================
// pmt_coi_judge_checker.sv : map alignment and holdoff look-ahead
// =============================================================================

module pmt_coi_judge_checker (
    input logic clk,
    input logic reset,
    input logic map_result_valid,
    input logic lookup_stage_valid,
    input logic judge_record,
    input logic held_off,
    input logic held_off_direct
);

  map_result_in_step :
  assert property (@(posedge clk) disable iff (reset) map_result_valid |-> lookup_stage_valid);

  holdoff_look_ahead_exact :
  assert property (@(posedge clk) disable iff (reset) judge_record |-> held_off == held_off_direct);

endmodule
