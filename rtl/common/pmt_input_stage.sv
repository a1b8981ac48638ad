// =============================================================================
// pmt_input_stage.sv : input register and spare, one gate after the port
// =============================================================================

module pmt_input_stage #(
    parameter int WIDTH = 8
) (
    input logic clk,
    input logic reset,

    input  logic             in_valid,
    output logic             in_ready,
    input  logic [WIDTH-1:0] in_data,

    output logic             out_valid,
    input  logic             out_ready,
    output logic [WIDTH-1:0] out_data
);

  // Each input bit reaches its flops through one AO22 of pmt_pick, with
  // selects that come from flops and out_ready only, so the port stays
  // registered on this side. The registers load whether or not in_valid is
  // set, and only the valid bits look at it.
  logic             spare_valid;
  logic [WIDTH-1:0] spare_data;
  logic             pop;
  logic             refill;
  logic             take_input;
  logic             keep_main;
  logic [WIDTH-1:0] kept_data;
  logic [WIDTH-1:0] out_data_next;
  logic [WIDTH-1:0] spare_data_next;
  logic             out_valid_next;
  logic             spare_valid_next;
  logic             ready_next;

  assign pop        = out_valid && out_ready;
  assign refill     = !out_valid || pop;

  // Main register sources: the port, the spare or itself
  assign take_input = refill && !spare_valid;
  assign keep_main  = !refill;
  assign kept_data  = refill ? spare_data : out_data;

  pmt_pick #(
      .WIDTH(WIDTH)
  ) u_main_pick (
      .select  (take_input),
      .select_n(!take_input),
      .chosen  (in_data),
      .other   (kept_data),
      .result  (out_data_next)
  );

  pmt_pick #(
      .WIDTH(WIDTH)
  ) u_spare_pick (
      .select  (!spare_valid),
      .select_n(spare_valid),
      .chosen  (in_data),
      .other   (spare_data),
      .result  (spare_data_next)
  );

  // Valid bits and ready with and without an arriving entry. The spare is
  // only ever valid beside a valid main register. in_ready is a flop of its
  // own, low from the second cycle of reset to the first cycle after it, so
  // the port accepts nothing across a reset.
  pmt_pick #(
      .WIDTH(3)
  ) u_valid_pick (
      .select(in_valid),
      .select_n(!in_valid),
      .chosen({
        !reset && (in_ready || spare_valid || keep_main),
        !reset && keep_main && (in_ready || spare_valid),
        !reset && !(keep_main && (in_ready || spare_valid))
      }),
      .other({
        !reset && (spare_valid || keep_main),
        !reset && spare_valid && keep_main,
        !reset && !(spare_valid && keep_main)
      }),
      .result({out_valid_next, spare_valid_next, ready_next})
  );

  always_ff @(posedge clk) begin
    in_ready    <= ready_next;
    out_valid   <= out_valid_next;
    spare_valid <= spare_valid_next;
    out_data    <= out_data_next;
    spare_data  <= spare_data_next;
  end

endmodule
