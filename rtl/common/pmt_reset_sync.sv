// =============================================================================
// pmt_reset_sync.sv : reset level synchronizer into another domain
// =============================================================================

module pmt_reset_sync #(
    parameter int STAGES = 3
) (
    input  logic clk,
    input  logic reset_in,
    output logic reset_out
);

  // Powers up asserted so the destination sees reset before the first release
  logic [STAGES-1:0] stage;

  always_ff @(posedge clk) begin
    stage <= {stage[STAGES-2:0], reset_in};
  end

  assign reset_out = |stage;

endmodule
