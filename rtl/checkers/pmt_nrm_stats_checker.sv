// =============================================================================
// pmt_nrm_stats_checker.sv : statistics read-modify-write hazard rules
// =============================================================================

module pmt_nrm_stats_checker #(
    parameter int ADDR_W = 9
) (
    input logic              clk,
    input logic              reset,
    input logic              read_enable,
    input logic [ADDR_W-1:0] read_address,
    input logic              pending_read   [1:6],
    input logic [ADDR_W-1:0] pending_address[1:6]
);

  // A word is never read again before its write-back, so no bypass is needed
  logic hazard;

  always_comb begin
    hazard = 1'b0;
    for (int k = 1; k <= 6; k++) begin
      if (pending_read[k] && pending_address[k] == read_address) begin
        hazard = 1'b1;
      end
    end
  end

  no_read_before_write_back :
  assert property (@(posedge clk) disable iff (reset) read_enable |-> !hazard);

endmodule
