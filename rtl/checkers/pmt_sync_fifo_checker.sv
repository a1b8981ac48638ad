// =============================================================================
// pmt_sync_fifo_checker.sv : occupancy and handshake rules of the FIFO
// =============================================================================

module pmt_sync_fifo_checker #(
    parameter  int WIDTH   = 32,
    parameter  int DEPTH   = 4,
    localparam int COUNT_W = $clog2(DEPTH + 1)
) (
    input logic               clk,
    input logic               reset,
    input logic               in_ready,
    input logic               out_valid,
    input logic               out_ready,
    input logic [  WIDTH-1:0] out_data,
    input logic [COUNT_W-1:0] count
);

  count_in_range :
  assert property (@(posedge clk) disable iff (reset) count <= COUNT_W'(DEPTH));

  full_refuses :
  assert property (@(posedge clk) disable iff (reset) count == COUNT_W'(DEPTH) |-> !in_ready);

  output_held :
  assert property (@(posedge clk) disable iff (reset)
                   out_valid && !out_ready |=> out_valid && $stable(
      out_data
  ));

endmodule
