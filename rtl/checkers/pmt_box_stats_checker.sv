// =============================================================================
// pmt_box_stats_checker.sv : statistics hold rules of the boxcar unit
// =============================================================================

module pmt_box_stats_checker
  import pmt_pkg::*;
(
    input logic          clk,
    input logic          reset,
    input logic          update_ready,
    input logic          update_pending,
    input logic          event_valid,
    input logic          trial_event,
    input box_hold_t     hold_limit,
    input box_mean_t     held_mean,
    input box_variance_t held_variance,
    input box_hold_t     held_hold,
    input logic          write,
    input box_mean_t     write_mean,
    input box_variance_t write_variance,
    input box_hold_t     write_hold
);

  // ---------------------------------------------------------------------------
  // The event flag of a trial follows its update
  // ---------------------------------------------------------------------------
  event_after_update :
  assert property (@(posedge clk) disable iff (reset) event_valid |-> update_pending);

  one_update_at_a_time :
  assert property (@(posedge clk) disable iff (reset) update_ready |-> !update_pending);

  // ---------------------------------------------------------------------------
  // Held entries
  // ---------------------------------------------------------------------------
  hold_within_limit :
  assert property (@(posedge clk) disable iff (reset) write |-> write_hold <= hold_limit);

  hold_counts_up_or_clears :
  assert property (@(posedge clk) disable iff (reset)
                   write |-> write_hold == '0 || write_hold == held_hold + 1'b1);

  hold_needs_event :
  assert property (@(posedge clk) disable iff (reset) event_valid && !trial_event |=>
                   write_hold == '0);

  held_entry_unchanged :
  assert property (@(posedge clk) disable iff (reset) write && write_hold != '0 |->
                   write_mean == held_mean && write_variance == held_variance);

endmodule
