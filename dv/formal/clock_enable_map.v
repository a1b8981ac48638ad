// =============================================================================
// clock_enable_map.v : clocked flops to enabled flops of the solver clock
// =============================================================================

// Techmap rule for the async FIFO proof, applied after dffunmap. The flop's
// clock input becomes the enable of a flop on the solver's own step, so a
// flop takes its next value in every step in which its clock input is high.
module \$dff (CLK, D, Q);
  parameter WIDTH = 1;
  parameter CLK_POLARITY = 1'b1;

  input              CLK;
  input  [WIDTH-1:0] D;
  output [WIDTH-1:0] Q;

  wire tick = CLK_POLARITY ? CLK : !CLK;

  \$ff #(
      .WIDTH(WIDTH)
  ) _TECHMAP_REPLACE_ (
      .D(tick ? D : Q),
      .Q(Q)
  );
endmodule
