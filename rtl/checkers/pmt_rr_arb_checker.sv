// =============================================================================
// pmt_rr_arb_checker.sv : grant is one-hot and follows requests
// =============================================================================

module pmt_rr_arb_checker #(
    parameter int N = 4
) (
    input logic         clk,
    input logic         reset,
    input logic [N-1:0] request,
    input logic [N-1:0] grant
);

  grant_one_hot :
  assert property (@(posedge clk) disable iff (reset) $onehot0(grant));

  grant_requested :
  assert property (@(posedge clk) disable iff (reset) (grant & ~request) == '0);

  grant_when_requested :
  assert property (@(posedge clk) disable iff (reset) request != '0 |-> grant != '0);

endmodule
