// =============================================================================
// rr_arb_formal.sv : grant rules and fairness of the round-robin arbiter
// =============================================================================

module rr_arb_formal #(
    parameter  int N       = 3,
    localparam int COUNT_W = $clog2(N + 1)
) (
    input logic         clk,
    input logic         reset,
    input logic [N-1:0] request,
    input logic         accept
);

  logic [N-1:0] grant;

  // The solver starts from reset
  logic         started = 1'b0;

  always_ff @(posedge clk) started <= 1'b1;

  always_comb begin
    if (!started) assume (reset);
  end

  pmt_rr_arb #(
      .N(N)
  ) u_arb (
      .clk    (clk),
      .reset  (reset),
      .request(request),
      .accept (accept),
      .grant  (grant)
  );

  grant_one_hot :
  assert property (@(posedge clk) disable iff (reset) (grant & (grant - 1'b1)) == '0);

  grant_requested :
  assert property (@(posedge clk) disable iff (reset) (grant & ~request) == '0);

  grant_when_requested :
  assert property (@(posedge clk) disable iff (reset) request == '0 || grant != '0);

  // ---------------------------------------------------------------------------
  // Fairness
  // ---------------------------------------------------------------------------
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
