// =============================================================================
// pmt_ram_sp.sv : single-port RAM wrapper
// =============================================================================

module pmt_ram_sp #(
    parameter int WIDTH = 32,
    parameter int DEPTH = 64,
    localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk,
    input  logic              enable,
    input  logic              write_enable,
    input  logic [ADDR_W-1:0] address,
    input  logic [ WIDTH-1:0] write_data,
    output logic [ WIDTH-1:0] read_data
);

  logic [WIDTH-1:0] storage[DEPTH];

  // A write returns no read data
  always_ff @(posedge clk) begin
    if (enable) begin
      if (write_enable) begin
        storage[address] <= write_data;
      end else begin
        read_data <= storage[address];
      end
    end
  end

endmodule
