// =============================================================================
// pmt_ram_1r1w.sv : one-read one-write RAM wrapper
// =============================================================================

module pmt_ram_1r1w #(
    parameter int WIDTH = 32,
    parameter int DEPTH = 64,
    localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk,
    input  logic              write_enable,
    input  logic [ADDR_W-1:0] write_address,
    input  logic [ WIDTH-1:0] write_data,
    input  logic              read_enable,
    input  logic [ADDR_W-1:0] read_address,
    output logic [ WIDTH-1:0] read_data
);

  // Behavioural array; a read of the address being written returns the old word
  logic [WIDTH-1:0] storage[DEPTH];

  always_ff @(posedge clk) begin
    if (write_enable) begin
      storage[write_address] <= write_data;
    end
    if (read_enable) begin
      read_data <= storage[read_address];
    end
  end

endmodule
