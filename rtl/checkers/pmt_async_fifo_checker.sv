// =============================================================================
// pmt_async_fifo_checker.sv : handshake and reset rules of the async FIFO
// =============================================================================

module pmt_async_fifo_checker #(
    parameter  int WIDTH      = 72,
    parameter  int DEPTH_LOG2 = 5,
    localparam int SLOTS_LOG2 = DEPTH_LOG2 + 2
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
  // Every written word gets a tag, the count of words written before it, and
  // is kept in a shadow by tag. A write reset binds once the write side runs
  // again, because until the read side has seen it, words written before it
  // may still be read in order. A read reset binds at once. The first word
  // read after the read side held must be the first one written after the
  // write side stopped for the handshake that the read side last held in.
  // Tags are compared by their distance from the write count, so that their
  // start value does not matter.
  logic [          63:0] write_count;
  logic [          63:0] reset_tag;
  logic [          63:0] write_floor;
  logic [          63:0] write_floor_now;
  logic [          63:0] first_tag;
  logic [          63:0] read_floor;
  logic [          63:0] last_tag;
  logic [          63:0] read_tag;
  logic [          63:0] read_age;
  logic                  has_read;
  logic                  in_run;
  logic [          63:0] shadow_tag      [1 << SLOTS_LOG2];
  logic [     WIDTH-1:0] shadow_data     [1 << SLOTS_LOG2];
  logic [SLOTS_LOG2-1:0] read_slot;

  always_ff @(posedge wr_clk) begin
    if (wr_valid && wr_ready) begin
      write_count <= write_count + 1'b1;
      shadow_tag[write_count[SLOTS_LOG2-1:0]] <= write_count;
      shadow_data[write_count[SLOTS_LOG2-1:0]] <= wr_data;
    end
  end

  assign write_floor_now = wr_in_reset ? write_floor : reset_tag;

  always_ff @(posedge wr_clk) begin
    if (wr_reset) reset_tag <= write_count;
    write_floor <= write_floor_now;
  end

  always_ff @(posedge rd_clk) begin
    if (rd_reset) read_floor <= write_count;
  end

  assign read_tag  = in_run ? last_tag + 1'b1 : first_tag;
  assign read_slot = read_tag[SLOTS_LOG2-1:0];

  assign read_age  = write_count - read_tag;

  // The write side stops within a few cycles of the read side holding and
  // runs again only after the read side has left its hold, so the count in
  // the last cycle of the hold is the tag of the first word of the new run.
  // The count when the write side leaves its own handshake is not, because a
  // further write reset may already have started when that word is read.
  always_ff @(posedge rd_clk) begin
    if (rd_in_reset) first_tag <= write_count;
  end

  // A read reset may clear the last tag, because the read floor covers it
  always_ff @(posedge rd_clk) begin
    if (rd_reset) begin
      has_read <= 1'b0;
    end else if (rd_valid && rd_ready) begin
      last_tag <= read_tag;
      has_read <= 1'b1;
    end
  end

  always_ff @(posedge rd_clk) begin
    if (rd_in_reset) begin
      in_run <= 1'b0;
    end else if (rd_valid && rd_ready) begin
      in_run <= 1'b1;
    end
  end

  read_written :
  assert property (@(posedge rd_clk) rd_valid |->
                   read_age != '0 && read_age <= write_count - write_floor_now &&
                   read_age <= write_count - read_floor);

  read_in_order :
  assert property (@(posedge rd_clk) rd_valid |->
                   shadow_tag[read_slot] == read_tag && shadow_data[read_slot] == rd_data);

  read_not_repeated :
  assert property (@(posedge rd_clk) rd_valid && has_read |-> read_age < write_count - last_tag);

endmodule
