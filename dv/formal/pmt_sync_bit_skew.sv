// =============================================================================
// pmt_sync_bit_skew.sv : formal synchronizer with a free delay per bit
// =============================================================================

// Read by the async FIFO proof in place of pmt_sync_bit, with the same name
// and ports. The first stage of each bit may keep its old value for one edge
// after its input changed, but never on two edges in a row, so every change
// arrives in order after two or three edges. The choice is left undriven, and
// SymbiYosys makes it a free input of every step.
module pmt_sync_bit #(
    parameter int WIDTH = 1,
    parameter int STAGES = 2,
    parameter logic [WIDTH-1:0] RESET_VALUE = '0
) (
    input  logic             clk,
    input  logic             reset,
    input  logic [WIDTH-1:0] d,
    output logic [WIDTH-1:0] q
);

  logic [WIDTH-1:0] stage[STAGES];
  wire [WIDTH-1:0] late_choice;
  logic [WIDTH-1:0] held;
  logic [WIDTH-1:0] hold_now;

  assign hold_now = late_choice & ~held & (d ^ stage[0]);

  always_ff @(posedge clk) begin
    if (reset) begin
      for (int i = 0; i < STAGES; i++) begin
        stage[i] <= RESET_VALUE;
      end
      held <= '0;
    end else begin
      stage[0] <= (stage[0] & hold_now) | (d & ~hold_now);
      for (int i = 1; i < STAGES; i++) begin
        stage[i] <= stage[i-1];
      end
      held <= hold_now;
    end
  end

  assign q = stage[STAGES-1];

endmodule
