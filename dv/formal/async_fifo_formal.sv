// =============================================================================
// async_fifo_formal.sv : order across the reset handshake of the async FIFO
// =============================================================================

module async_fifo_formal #(
    parameter  int DEPTH_LOG2 = 2,
    parameter  int MAX_LEAD   = 1,
    localparam int WIDTH      = DEPTH_LOG2 + 2
) (
    input logic wr_clk,
    input logic wr_reset_request,
    input logic wr_valid,
    input logic rd_clk,
    input logic rd_reset_request,
    input logic rd_ready
);

  // Power-up reset is held on both sides until each clock has ticked
  // RESET_EDGES times. The synchronizers have no reset, so a shorter overlap
  // lets the read side finish its handshake on their power-up contents.
  localparam int RESET_EDGES = 4;

  logic [2:0] wr_edges = '0;
  logic [2:0] rd_edges = '0;

  always_ff @(posedge wr_clk) begin
    if (int'(wr_edges) < RESET_EDGES) wr_edges <= wr_edges + 1'b1;
  end

  always_ff @(posedge rd_clk) begin
    if (int'(rd_edges) < RESET_EDGES) rd_edges <= rd_edges + 1'b1;
  end

  // The MAC and core clocks are within a few percent of each other, so the
  // edge counts of the two clocks are kept within MAX_LEAD of each other.
  logic [2:0] wr_ticks = '0;
  logic [2:0] rd_ticks = '0;
  logic [2:0] tick_lead;

  always_ff @(posedge wr_clk) wr_ticks <= wr_ticks + 1'b1;
  always_ff @(posedge rd_clk) rd_ticks <= rd_ticks + 1'b1;

  assign tick_lead = wr_ticks - rd_ticks;

  always_comb begin
    assume (int'(tick_lead) <= MAX_LEAD || int'(tick_lead) >= 8 - MAX_LEAD);
  end

  logic powered;

  assign powered = int'(wr_edges) == RESET_EDGES && int'(rd_edges) == RESET_EDGES;

  always_comb begin
    if (!powered) assume (wr_reset_request && rd_reset_request);
  end

  // Each side's reset comes through its own synchronizer, as in the design
  logic wr_reset;
  logic rd_reset;

  pmt_reset_sync u_wr_reset_sync (
      .clk      (wr_clk),
      .reset_in (wr_reset_request),
      .reset_out(wr_reset)
  );

  pmt_reset_sync u_rd_reset_sync (
      .clk      (rd_clk),
      .reset_in (rd_reset_request),
      .reset_out(rd_reset)
  );

  logic             wr_ready;
  logic             wr_in_reset;
  logic             rd_valid;
  logic [WIDTH-1:0] rd_data;
  logic             rd_in_reset;

  // Words carry their own index since the pointers last cleared, wider than
  // the pointers, so a stale or repeated word reads back with the wrong index
  logic [WIDTH-1:0] write_count;
  logic [WIDTH-1:0] read_count;

  pmt_async_fifo #(
      .WIDTH     (WIDTH),
      .DEPTH_LOG2(DEPTH_LOG2)
  ) u_fifo (
      .wr_clk     (wr_clk),
      .wr_reset   (wr_reset),
      .wr_valid   (wr_valid),
      .wr_ready   (wr_ready),
      .wr_data    (write_count),
      .wr_in_reset(wr_in_reset),
      .rd_clk     (rd_clk),
      .rd_reset   (rd_reset),
      .rd_valid   (rd_valid),
      .rd_ready   (rd_ready),
      .rd_data    (rd_data),
      .rd_in_reset(rd_in_reset)
  );

  always_ff @(posedge wr_clk) begin
    if (wr_in_reset) begin
      write_count <= '0;
    end else if (wr_valid && wr_ready) begin
      write_count <= write_count + 1'b1;
    end
  end

  always_ff @(posedge rd_clk) begin
    if (rd_in_reset) begin
      read_count <= '0;
    end else if (rd_valid && rd_ready) begin
      read_count <= read_count + 1'b1;
    end
  end

  write_blocked_in_reset :
  assert property (@(posedge wr_clk) !powered || !wr_in_reset || !wr_ready);

  read_blocked_in_reset :
  assert property (@(posedge rd_clk) !powered || !rd_in_reset || !rd_valid);

  read_in_order :
  assert property (@(posedge rd_clk) !powered || !rd_valid || rd_data == read_count);

endmodule
