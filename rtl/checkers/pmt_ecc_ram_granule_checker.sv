// =============================================================================
// pmt_ecc_ram_granule_checker.sv : scrub steps of the granule-coded RAMs
// =============================================================================

module pmt_ecc_ram_granule_checker #(
    parameter  int DEPTH  = 64,
    localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input logic              clk,
    input logic              reset,
    input logic              write_enable,
    input logic [ADDR_W-1:0] write_address,
    input logic              read_enable,
    input logic [ADDR_W-1:0] read_address,
    input logic              scrub_read,
    input logic              scrub_write
);

  scrub_read_in_idle_cycle :
  assert property (@(posedge clk) disable iff (reset) scrub_read |-> !read_enable && !write_enable);

  scrub_write_in_free_cycle :
  assert property (@(posedge clk) disable iff (reset) scrub_write |-> !write_enable);

  write_address_in_range :
  assert property (@(posedge clk) disable iff (reset) write_enable |-> int'(write_address) < DEPTH);

  read_address_in_range :
  assert property (@(posedge clk) disable iff (reset) read_enable |-> int'(read_address) < DEPTH);

endmodule
