// =============================================================================
// pmt_async_fifo_checker.sv : handshake and reset rules of the async FIFO
// =============================================================================

module pmt_async_fifo_checker #(
    parameter  int WIDTH      = 72,
    parameter  int DEPTH_LOG2 = 5,
    localparam int COUNT_W    = DEPTH_LOG2 + 2
) (
    input logic             wr_clk,
    input logic             wr_reset,
    input logic             wr_valid,
    input logic             wr_ready,
    input logic [WIDTH-1:0] wr_data,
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

  // ---------------------------------------------------------------------------
  // Order across resets
  // ---------------------------------------------------------------------------
  // Each side counts its transfers since its pointer last cleared. A word is
  // kept with its write index, and the read side must find its own index
  // there, so a stale, skipped or repeated word is caught.
  logic [   COUNT_W-1:0] write_count;
  logic [   COUNT_W-1:0] read_count;
  logic [   COUNT_W-1:0] shadow_index[1 << DEPTH_LOG2];
  logic [     WIDTH-1:0] shadow_data [1 << DEPTH_LOG2];
  logic [DEPTH_LOG2-1:0] read_slot;

  always_ff @(posedge wr_clk) begin
    if (wr_in_reset) begin
      write_count <= '0;
    end else if (wr_valid && wr_ready) begin
      write_count <= write_count + 1'b1;
      shadow_index[write_count[DEPTH_LOG2-1:0]] <= write_count;
      shadow_data[write_count[DEPTH_LOG2-1:0]] <= wr_data;
    end
  end

  always_ff @(posedge rd_clk) begin
    if (rd_in_reset) begin
      read_count <= '0;
    end else if (rd_valid && rd_ready) begin
      read_count <= read_count + 1'b1;
    end
  end

  assign read_slot = read_count[DEPTH_LOG2-1:0];

  read_in_order :
  assert property (@(posedge rd_clk) disable iff (rd_reset || rd_in_reset)
                   rd_valid |-> shadow_index[read_slot] == read_count &&
                                shadow_data[read_slot] == rd_data);

endmodule
