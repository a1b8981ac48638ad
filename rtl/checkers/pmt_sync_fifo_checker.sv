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
    input logic               in_valid,
    input logic               in_ready,
    input logic [  WIDTH-1:0] in_data,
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

  // ---------------------------------------------------------------------------
  // Watched word
  // ---------------------------------------------------------------------------
  // Each accepted word that finds no word watched is followed to the output,
  // counting the words still ahead of it.
  logic               push;
  logic               pop;
  logic               tracking;
  logic [  WIDTH-1:0] watched;
  logic [COUNT_W-1:0] ahead;

  assign push = in_valid && in_ready;
  assign pop  = out_valid && out_ready;

  always_ff @(posedge clk) begin
    if (reset) begin
      tracking <= 1'b0;
      watched  <= '0;
      ahead    <= '0;
    end else if (!tracking && push) begin
      tracking <= 1'b1;
      watched  <= in_data;
      ahead    <= count - COUNT_W'(pop);
    end else if (tracking && pop) begin
      tracking <= ahead != '0;
      ahead    <= ahead - 1'b1;
    end
  end

  watched_held :
  assert property (@(posedge clk) disable iff (reset) tracking |-> ahead < count);

  watched_in_order :
  assert property (@(posedge clk) disable iff (reset)
                   tracking && ahead == '0 |-> out_valid && out_data == watched);

endmodule
