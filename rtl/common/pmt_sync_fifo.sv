// =============================================================================
// pmt_sync_fifo.sv : single-clock FIFO with valid/ready on both sides
// =============================================================================

module pmt_sync_fifo #(
    parameter  int WIDTH   = 32,
    parameter  int DEPTH   = 4,
    localparam int COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic               clk,
    input  logic               reset,
    input  logic               in_valid,
    output logic               in_ready,
    input  logic [  WIDTH-1:0] in_data,
    output logic               out_valid,
    input  logic               out_ready,
    output logic [  WIDTH-1:0] out_data,
    output logic [COUNT_W-1:0] count
);

  logic [WIDTH-1:0] storage      [DEPTH];
  logic [DEPTH-1:0] write_select;
  logic [DEPTH-1:0] read_select;
  logic             push;
  logic             pop;

  assign in_ready  = count != COUNT_W'(DEPTH);
  assign out_valid = count != '0;
  assign push      = in_valid && in_ready;
  assign pop       = out_valid && out_ready;

  // One-hot pointers, so the read is an AND-OR of the entries rather than a
  // mux tree on a binary pointer
  function automatic logic [DEPTH-1:0] rotate(input logic [DEPTH-1:0] select);
    return DEPTH'(select << 1) | DEPTH'(select >> (DEPTH - 1));
  endfunction

  always_comb begin
    out_data = '0;
    for (int entry = 0; entry < DEPTH; entry++) begin
      out_data = out_data | (storage[entry] & {WIDTH{read_select[entry]}});
    end
  end

  always_ff @(posedge clk) begin
    if (reset) begin
      write_select <= DEPTH'(1);
      read_select  <= DEPTH'(1);
      count        <= '0;
    end else begin
      if (push) begin
        write_select <= rotate(write_select);
      end
      if (pop) begin
        read_select <= rotate(read_select);
      end
      count <= count + COUNT_W'(push) - COUNT_W'(pop);
    end
  end

  for (genvar entry = 0; entry < DEPTH; entry++) begin : g_entry
    always_ff @(posedge clk) begin
      if (push && write_select[entry]) begin
        storage[entry] <= in_data;
      end
    end
  end

endmodule
