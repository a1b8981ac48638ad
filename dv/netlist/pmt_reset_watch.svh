// =============================================================================
// pmt_reset_watch.svh : control outputs watched after reset from X
// =============================================================================
// Included by each reset bench, which declares clk, control, RESET_CYCLES,
// WATCH_CYCLES and the tasks release_reset and show_unknown.

int unknown_cycles = 0;

initial begin
  repeat (RESET_CYCLES) @(posedge clk);
  release_reset();

  // The last reset edge must already leave them known
  @(negedge clk);
  repeat (WATCH_CYCLES) begin
    if ((^control) === 1'bx) begin
      unknown_cycles++;
      if (unknown_cycles == 1) begin
        $display("unknown control output at %0t", $time);
        show_unknown();
      end
    end
    @(negedge clk);
  end

  if (unknown_cycles == 0)
    $display("NETLIST RESET PASSED: every control output known for %0d cycles", WATCH_CYCLES);
  else $display("NETLIST RESET FAILED: %0d cycles with an unknown control output", unknown_cycles);
  $finish;
end
