// =============================================================================
// pmt_mem_push_checker.sv : no push into a full FIFO with open in_ready
// =============================================================================

module pmt_mem_push_checker #(
    parameter int DEPTH   = 4,
    parameter int COUNT_W = $clog2(DEPTH + 1)
) (
    input logic               clk,
    input logic               reset,
    input logic               push,
    input logic [COUNT_W-1:0] count
);

  never_pushed_full :
  assert property (@(posedge clk) disable iff (reset) push |-> count != COUNT_W'(DEPTH));

endmodule
