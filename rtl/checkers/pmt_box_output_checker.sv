// =============================================================================
// pmt_box_output_checker.sv : result queue and copy stream bounds
// =============================================================================

module pmt_box_output_checker #(
    parameter int OUTPUT_DEPTH = 24,
    parameter int QUEUED_W     = 5
) (
    input logic                clk,
    input logic                reset,
    input logic [QUEUED_W-1:0] unread,
    input logic [QUEUED_W-1:0] queued,
    input logic                read_fresh,
    input logic                skid_valid,
    input logic                output_valid,
    input logic                output_load,
    input logic                output_pop
);

  // ---------------------------------------------------------------------------
  // Result queue
  // ---------------------------------------------------------------------------
  unread_in_range :
  assert property (@(posedge clk) disable iff (reset) int'(unread) <= OUTPUT_DEPTH);

  registers_within_two :
  assert property (@(posedge clk) disable iff (reset)
                   int'(read_fresh) + int'(skid_valid) + int'(output_valid) <= 2);

  skid_not_overwritten :
  assert property (@(posedge clk) disable iff (reset) read_fresh && !output_load |-> !skid_valid);

  output_has_fields :
  assert property (@(posedge clk) disable iff (reset) output_pop |-> queued != '0);

endmodule
