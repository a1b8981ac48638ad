// =============================================================================
// pmt_port_stage.sv : output register and spare with one gate after ready
// =============================================================================

module pmt_port_stage #(
    parameter int WIDTH = 8,
    parameter bit SPARE = 1'b1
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

  // out_ready reaches each flop below through one AO22 of pmt_pick, so
  // the port input stays registered. The spare takes the entry that arrives
  // while the output waits, which keeps one transfer per cycle. Without it
  // the stage takes an entry only while the output register is empty.
  logic             spare_valid;
  logic [WIDTH-1:0] spare_data;
  logic             in_fire;
  logic             refill_valid;
  logic [WIDTH-1:0] refill_data;
  logic             hold_valid;
  logic [WIDTH-1:0] hold_data;
  logic             spare_kept;
  logic             out_valid_next;
  logic [WIDTH-1:0] out_data_next;

  assign in_ready = SPARE ? !spare_valid : !out_valid;
  assign in_fire = in_valid && in_ready;

  // Candidates with the output taken and with it waiting
  assign refill_valid = !reset && (spare_valid || in_fire);
  assign refill_data = spare_valid ? spare_data : in_data;
  assign hold_valid = !reset && (out_valid || spare_valid || in_fire);
  assign hold_data = out_valid ? out_data : refill_data;
  assign spare_kept = !reset && out_valid && (spare_valid || in_fire);

  if (SPARE) begin : g_spare
    logic spare_valid_next;

    pmt_pick #(
        .WIDTH(WIDTH + 2)
    ) u_pick (
        .select  (out_ready),
        .select_n(!out_ready),
        .chosen  ({refill_valid, 1'b0, refill_data}),
        .other   ({hold_valid, spare_kept, hold_data}),
        .result  ({out_valid_next, spare_valid_next, out_data_next})
    );

    always_ff @(posedge clk) begin
      spare_valid <= spare_valid_next;
      if (!spare_valid) begin
        spare_data <= in_data;
      end
    end
  end else begin : g_no_spare
    // The data loads only into an empty register, so only valid needs the pick
    pmt_pick u_pick (
        .select  (out_ready),
        .select_n(!out_ready),
        .chosen  (refill_valid),
        .other   (hold_valid),
        .result  (out_valid_next)
    );

    assign spare_valid   = 1'b0;
    assign spare_data    = '0;
    assign out_data_next = in_fire ? in_data : out_data;

    logic unused_spare;
    assign unused_spare = spare_kept ^ (|hold_data) ^ (|refill_data);
  end

  always_ff @(posedge clk) begin
    out_valid <= out_valid_next;
    out_data  <= out_data_next;
  end

endmodule
