// =============================================================================
// clock_enable_map.v : clocked flops to enabled flops of the solver clock
// =============================================================================

// Applied after dffunmap. Each flop moves to the solver clock with its own
// clock input as enable and takes its next value in every solver step in
// which that input is high.
module \$dff (
    CLK,
    D,
    Q
);
  parameter WIDTH = 1;
  parameter CLK_POLARITY = 1'b1;

  input CLK;
  input [WIDTH-1:0] D;
  output [WIDTH-1:0] Q;

  wire tick = CLK_POLARITY ? CLK : !CLK;

  \$ff #(
      .WIDTH(WIDTH)
  ) _TECHMAP_REPLACE_ (
      .D(tick ? D : Q),
      .Q(Q)
  );
endmodule
