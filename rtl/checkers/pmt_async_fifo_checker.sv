// =============================================================================
// pmt_async_fifo_checker.sv : handshake and reset rules of the async FIFO
// =============================================================================

module pmt_async_fifo_checker #(
    parameter int WIDTH = 72
) (
    input logic             wr_clk,
    input logic             wr_reset,
    input logic             wr_ready,
    input logic             wr_in_reset,
    input logic             rd_clk,
    input logic             rd_reset,
    input logic             rd_valid,
    input logic             rd_ready,
    input logic [WIDTH-1:0] rd_data,
    input logic             rd_in_reset
);

  // No transfer while either side is in reset
  write_blocked_in_reset :
  assert property (@(posedge wr_clk) (wr_reset || wr_in_reset) |-> !wr_ready);

  read_blocked_in_reset :
  assert property (@(posedge rd_clk) (rd_reset || rd_in_reset) |-> !rd_valid);

  // Offered data holds until taken
  read_data_stable :
  assert property (@(posedge rd_clk) disable iff (rd_reset || rd_in_reset)
                   rd_valid && !rd_ready |=> rd_valid && $stable(
      rd_data
  ));

endmodule
