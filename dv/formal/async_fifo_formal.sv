// =============================================================================
// async_fifo_formal.sv : async FIFO across resets at any clock ratio
// =============================================================================

module async_fifo_formal #(
    parameter  int DEPTH_LOG2 = 2,
    localparam int DEPTH      = 1 << DEPTH_LOG2,
    localparam int TAG_W      = DEPTH_LOG2 + 2,
    localparam int AGE_W      = DEPTH_LOG2 + 1
) (
    input logic wr_clk,
    input logic wr_reset,
    input logic wr_valid,
    input logic rd_clk,
    input logic rd_reset,
    input logic rd_ready
);

  localparam logic [AGE_W-1:0] AGE_MAX = '1;

  function automatic logic [AGE_W-1:0] age_after(input logic [AGE_W-1:0] age,
                                                 input logic [TAG_W-1:0] writes);
    return int'(age) + int'(writes) >= int'(AGE_MAX) ? AGE_MAX : age + AGE_W'(writes);
  endfunction

  // ---------------------------------------------------------------------------
  // Power-up
  // ---------------------------------------------------------------------------
  // The proof script turns each clock into the enable of its flops on the
  // solver clock, so either domain may tick or not in any solver step, at any
  // ratio and phase. Both resets are held until each clock has ticked four
  // times, so that the synchronizers have flushed their power-up contents.
  // Later resets are free in every step.
  localparam int RESET_EDGES = 4;

  logic [2:0] wr_edges = '0;
  logic [2:0] rd_edges = '0;
  logic       powered;

  always_ff @(posedge wr_clk) begin
    if (int'(wr_edges) < RESET_EDGES) wr_edges <= wr_edges + 1'b1;
  end

  always_ff @(posedge rd_clk) begin
    if (int'(rd_edges) < RESET_EDGES) rd_edges <= rd_edges + 1'b1;
  end

  assign powered = int'(wr_edges) == RESET_EDGES && int'(rd_edges) == RESET_EDGES;

  always_comb begin
    if (!powered) assume (wr_reset && rd_reset);
  end

  // ---------------------------------------------------------------------------
  // Unit under proof
  // ---------------------------------------------------------------------------
  logic             wr_ready;
  logic             wr_in_reset;
  logic             rd_valid;
  logic [TAG_W-1:0] rd_data;
  logic             rd_in_reset;
  logic [TAG_W-1:0] write_count = '0;

  pmt_async_fifo #(
      .WIDTH     (TAG_W),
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

  // ---------------------------------------------------------------------------
  // Write side tags
  // ---------------------------------------------------------------------------
  // Every word carries the count of words written before it, which never
  // resets. Ages count the words written since an event, saturating. Words
  // written before a write reset may still be read, in order, until the read
  // side has seen that reset, so the reset binds once the write side runs again.
  logic             write_fire;
  logic [AGE_W-1:0] write_reset_age = '0;
  logic [AGE_W-1:0] write_floor_age = '0;
  logic [AGE_W-1:0] write_floor_age_now;

  assign write_fire          = wr_valid && wr_ready;
  assign write_floor_age_now = wr_in_reset ? write_floor_age : write_reset_age;

  always_ff @(posedge wr_clk) begin
    if (write_fire) write_count <= write_count + 1'b1;
  end

  always_ff @(posedge wr_clk) begin
    if (wr_reset) begin
      write_reset_age <= '0;
    end else begin
      write_reset_age <= age_after(write_reset_age, TAG_W'(write_fire));
    end
  end

  always_ff @(posedge wr_clk) begin
    write_floor_age <= age_after(write_floor_age_now, TAG_W'(write_fire));
  end

  // ---------------------------------------------------------------------------
  // Read side ages
  // ---------------------------------------------------------------------------
  // The read side samples the tag count on each of its edges, so the words
  // written since its last edge are the difference.
  logic [TAG_W-1:0] seen_count = '0;
  logic [TAG_W-1:0] new_writes;
  logic [AGE_W-1:0] read_reset_age = '0;
  logic [AGE_W-1:0] read_reset_age_now;
  logic [AGE_W-1:0] last_read_age = '0;
  logic [AGE_W-1:0] last_read_age_now;
  logic [TAG_W-1:0] last_read = '0;
  logic [TAG_W-1:0] read_age;
  logic             has_read = 1'b0;
  logic             in_run = 1'b0;
  logic             read_fire;

  assign new_writes         = write_count - seen_count;
  assign read_reset_age_now = age_after(read_reset_age, new_writes);
  assign last_read_age_now  = age_after(last_read_age, new_writes);
  assign read_age           = write_count - rd_data;
  assign read_fire          = rd_valid && rd_ready;

  always_ff @(posedge rd_clk) seen_count <= write_count;

  always_ff @(posedge rd_clk) begin
    read_reset_age <= rd_reset ? '0 : read_reset_age_now;
  end

  always_ff @(posedge rd_clk) begin
    if (read_fire) begin
      last_read     <= rd_data;
      last_read_age <= read_age > TAG_W'(AGE_MAX) ? AGE_MAX : read_age[AGE_W-1:0];
      has_read      <= 1'b1;
    end else begin
      last_read_age <= last_read_age_now;
    end
  end

  // Reads since the read side last held must follow on one another
  always_ff @(posedge rd_clk) begin
    if (rd_in_reset) begin
      in_run <= 1'b0;
    end else if (read_fire) begin
      in_run <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  always_comb begin
    write_blocked_in_reset : assert (!wr_in_reset || !wr_ready);
    read_blocked_in_reset : assert (!rd_in_reset || !rd_valid);
    read_written :
    assert (!powered || !rd_valid || (read_age != '0 && read_age <= write_floor_age_now &&
                                      read_age <= read_reset_age_now));
    read_in_order : assert (!powered || !rd_valid || !in_run || rd_data == last_read + 1'b1);
    read_not_repeated : assert (!powered || !rd_valid || !has_read || read_age < last_read_age_now);
  end

endmodule
