// =============================================================================
// pmt_fakeram_model.sv : simulation model of the one-port fakeram7 macros
// =============================================================================

module pmt_fakeram_model #(
    parameter  int WIDTH  = 32,
    parameter  int DEPTH  = 256,
    localparam int ADDR_W = $clog2(DEPTH)
) (
    input  logic              clk,
    input  logic              ce_in,
    input  logic              we_in,
    input  logic [ADDR_W-1:0] addr_in,
    input  logic [ WIDTH-1:0] wd_in,
    output logic [ WIDTH-1:0] rd_out
);

  logic [WIDTH-1:0] storage[DEPTH];

  // The output holds through writes and idle cycles. The platform supplies no
  // behaviour for these cycles, so the wrapper's contract is modelled here.
  always_ff @(posedge clk) begin
    if (ce_in) begin
      if (we_in) begin
        storage[addr_in] <= wd_in;
      end else begin
        rd_out <= storage[addr_in];
      end
    end
  end

endmodule
