// =============================================================================
// pmt_port_fifo.sv : FIFO whose head is the output register
// =============================================================================

module pmt_port_fifo #(
    parameter  int WIDTH   = 8,
    parameter  int DEPTH   = 4,
    localparam int SPARES  = DEPTH - 1,
    localparam int INDEX_W = (SPARES > 1) ? $clog2(SPARES) : 1,
    localparam int COUNT_W = $clog2(DEPTH + 1)
) (
    input logic clk,
    input logic reset,

    input  logic             in_valid,
    output logic             in_ready,
    input  logic [WIDTH-1:0] in_data,

    output logic             out_valid,
    input  logic             out_ready,
    output logic [WIDTH-1:0] out_data,

    output logic [COUNT_W-1:0] count
);

  // Takes and gives entries in the cycles of pmt_sync_fifo of the same depth.
  // The head waits in the output register and the others in a ring of
  // spares. Every flop whose next value depends on out_ready is set through
  // one AO22 of pmt_pick, from its next value with the head taken and with
  // the head waiting, so out_ready stays registered at the port.
  logic [  WIDTH-1:0] storage      [SPARES];
  logic [INDEX_W-1:0] read_index;
  logic [INDEX_W-1:0] write_index;
  logic [COUNT_W-1:0] spare_count;
  logic               push;
  logic               spares_empty;

  assign in_ready = spare_count != COUNT_W'(SPARES);
  assign push = in_valid && in_ready;
  assign spares_empty = spare_count == '0;
  assign count = COUNT_W'(out_valid) + spare_count;

  function automatic logic [INDEX_W-1:0] advance(input logic [INDEX_W-1:0] index);
    return (index == INDEX_W'(SPARES - 1)) ? '0 : index + 1'b1;
  endfunction

  // A push always writes the slot at write_index, which is free. It only
  // counts as a spare when the head does not take it.
  always_ff @(posedge clk) begin
    for (int slot = 0; slot < SPARES; slot++) begin
      if (push && write_index == INDEX_W'(slot)) begin
        storage[slot] <= in_data;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Next state with the head taken and with it waiting
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic               valid;
    logic [INDEX_W-1:0] read_index;
    logic [INDEX_W-1:0] write_index;
    logic [COUNT_W-1:0] spare_count;
    logic [WIDTH-1:0]   data;
  } state_t;

  state_t taken;
  state_t waiting;
  state_t next;

  always_comb begin
    // Head taken, or no head: the oldest spare or the push becomes the head
    taken.valid         = !spares_empty || push;
    taken.read_index    = spares_empty ? read_index : advance(read_index);
    taken.write_index   = (push && !spares_empty) ? advance(write_index) : write_index;
    taken.spare_count   = spare_count - COUNT_W'(!spares_empty) + COUNT_W'(push && !spares_empty);
    taken.data          = spares_empty ? in_data : storage[read_index];

    // Head waiting: the push joins the spares
    waiting.valid       = 1'b1;
    waiting.read_index  = read_index;
    waiting.write_index = push ? advance(write_index) : write_index;
    waiting.spare_count = spare_count + COUNT_W'(push);
    waiting.data        = out_data;

    if (!out_valid) begin
      waiting = taken;
    end
    if (reset) begin
      taken.valid         = 1'b0;
      taken.read_index    = '0;
      taken.write_index   = '0;
      taken.spare_count   = '0;
      waiting.valid       = 1'b0;
      waiting.read_index  = '0;
      waiting.write_index = '0;
      waiting.spare_count = '0;
    end
  end

  pmt_pick #(
      .WIDTH($bits(state_t))
  ) u_pick (
      .select  (out_ready),
      .select_n(!out_ready),
      .chosen  (taken),
      .other   (waiting),
      .result  (next)
  );

  always_ff @(posedge clk) begin
    out_valid   <= next.valid;
    read_index  <= next.read_index;
    write_index <= next.write_index;
    spare_count <= next.spare_count;
    out_data    <= next.data;
  end

endmodule
