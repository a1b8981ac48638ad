// =============================================================================
// pmt_ecc_ram_mirror_checker.sv : mirrored RAM scrub and write-back timing
// =============================================================================

module pmt_ecc_ram_mirror_checker #(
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
    input logic              fix_valid,
    input logic              fix_write,
    input logic [ADDR_W-1:0] fix_address
);

  scrub_read_in_idle_cycle :
  assert property (@(posedge clk) disable iff (reset) scrub_read |-> !read_enable && !write_enable && !fix_valid);

  fix_write_in_free_cycle :
  assert property (@(posedge clk) disable iff (reset) fix_write |-> !write_enable);

  fix_leaves_when_port_free :
  assert property (@(posedge clk) disable iff (reset) fix_valid && !write_enable |=> !fix_valid);

  addresses_in_range :
  assert property (@(posedge clk) disable iff (reset)
      (!write_enable || int'(write_address) < DEPTH) && (!read_enable || int'(read_address) < DEPTH)
      && (!fix_valid || int'(fix_address) < DEPTH));

endmodule
