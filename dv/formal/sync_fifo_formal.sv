// =============================================================================
// sync_fifo_formal.sv : order and occupancy of the single-clock FIFO
// =============================================================================

module sync_fifo_formal #(
    parameter  int WIDTH   = 2,
    parameter  int DEPTH   = 2,
    localparam int COUNT_W = $clog2(DEPTH + 1)
) (
    input logic             clk,
    input logic             reset,
    input logic             in_valid,
    input logic [WIDTH-1:0] in_data,
    input logic             out_ready,
    input logic             watch
);

  logic               in_ready;
  logic               out_valid;
  logic [  WIDTH-1:0] out_data;
  logic [COUNT_W-1:0] count;

  // The solver starts from reset
  logic               started = 1'b0;

  always_ff @(posedge clk) started <= 1'b1;

  always_comb begin
    if (!started) assume (reset);
  end

  pmt_sync_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_fifo (
      .clk      (clk),
      .reset    (reset),
      .in_valid (in_valid),
      .in_ready (in_ready),
      .in_data  (in_data),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data (out_data),
      .count    (count)
  );

  // ---------------------------------------------------------------------------
  // Watched word
  // ---------------------------------------------------------------------------
  // The solver picks any accepted word and follows it to the output, counting
  // the words still ahead of it.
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
    end else if (!tracking && push && watch) begin
      tracking <= 1'b1;
      watched  <= in_data;
      ahead    <= count - COUNT_W'(pop);
    end else if (tracking && pop) begin
      tracking <= ahead != '0;
      ahead    <= ahead - 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  count_in_range :
  assert property (@(posedge clk) disable iff (reset) count <= COUNT_W'(DEPTH));

  watched_held :
  assert property (@(posedge clk) disable iff (reset) !tracking || ahead < count);

  watched_in_order :
  assert property (@(posedge clk) disable iff (reset)
                   !tracking || ahead != '0 || out_valid && out_data == watched);

endmodule
