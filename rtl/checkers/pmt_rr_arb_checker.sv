// =============================================================================
// pmt_rr_arb_checker.sv : grant is one-hot and follows requests
// =============================================================================

module pmt_rr_arb_checker #(
    parameter  int N       = 4,
    localparam int COUNT_W = $clog2(N + 1)
) (
    input logic         clk,
    input logic         reset,
    input logic [N-1:0] request,
    input logic         accept,
    input logic [N-1:0] grant
);

  grant_one_hot :
  assert property (@(posedge clk) disable iff (reset) $onehot0(grant));

  grant_requested :
  assert property (@(posedge clk) disable iff (reset) (grant & ~request) == '0);

  grant_when_requested :
  assert property (@(posedge clk) disable iff (reset) request != '0 |-> grant != '0);

  // Grants taken by others while a request waits, cleared when it is served
  // or withdrawn
  for (genvar i = 0; i < N; i++) begin : g_requester
    logic [COUNT_W-1:0] passed_over;

    always_ff @(posedge clk) begin
      if (reset || !request[i] || (grant[i] && accept)) begin
        passed_over <= '0;
      end else if (accept && grant != '0) begin
        passed_over <= passed_over + 1'b1;
      end
    end

    served_in_turn :
    assert property (@(posedge clk) disable iff (reset) passed_over < COUNT_W'(N));
  end

endmodule
