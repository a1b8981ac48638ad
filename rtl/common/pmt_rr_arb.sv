// =============================================================================
// pmt_rr_arb.sv : round-robin arbiter with one-hot grant
// =============================================================================

module pmt_rr_arb #(
    parameter int N = 4
) (
    input  logic         clk,
    input  logic         reset,
    input  logic [N-1:0] request,
    input  logic         accept,
    output logic [N-1:0] grant
);

  // Requesters above the last winner go first
  logic [N-1:0] last_grant;
  logic [N-1:0] mask;
  logic [N-1:0] masked_request;
  logic [N-1:0] masked_grant;
  logic [N-1:0] plain_grant;

  assign mask           = ~((last_grant << 1) - N'(1));

  assign masked_request = request & mask;
  assign masked_grant   = masked_request & (~masked_request + 1'b1);
  assign plain_grant    = request & (~request + 1'b1);
  assign grant          = (masked_request != '0) ? masked_grant : plain_grant;

  always_ff @(posedge clk) begin
    if (reset) begin
      last_grant <= '0;
    end else if (accept && grant != '0) begin
      last_grant <= grant;
    end
  end

endmodule
