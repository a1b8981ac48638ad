// =============================================================================
// pmt_coi_decide_checker.sv : record and beam-block queue rules
// =============================================================================

module pmt_coi_decide_checker
  import pmt_pkg::*;
#(
    parameter  int HOLD_DEPTH    = 256,
    parameter  int GROUP_DEPTH   = 8,
    localparam int HOLD_COUNT_W  = $clog2(HOLD_DEPTH) + 1,
    localparam int GROUP_COUNT_W = $clog2(GROUP_DEPTH + 1)
) (
    input logic                      clk,
    input logic                      reset,
    input logic                      record_take,
    input beam_t                     record_beam,
    input logic                      done_take,
    input beam_t                     done_beam,
    input logic  [              5:0] pending_records,
    input logic                      group_room,
    input logic  [GROUP_COUNT_W-1:0] group_count,
    input logic                      head_valid,
    input logic                      head_damaged,
    input logic                      group_pop,
    input logic                      forced,
    input logic  [ HOLD_COUNT_W-1:0] hold_count,
    input logic                      hold_read,
    input logic                      issue_valid,
    input logic                      prefetch_room,
    input logic  [              2:0] prefetch_count,
    input logic  [              2:0] lookup_count,
    input logic                      queue_next_valid,
    input logic                      queue_returning
);

  // Records between two block ends belong to one beam
  beam_t group_beam;

  always_ff @(posedge clk) begin
    if (record_take && (pending_records == '0 || done_take)) begin
      group_beam <= record_beam;
    end
  end

  records_of_one_beam :
  assert property (@(posedge clk) disable iff (reset)
                   record_take && pending_records != '0 |-> record_beam == group_beam);

  block_end_of_that_beam :
  assert property (@(posedge clk) disable iff (reset)
                   done_take && pending_records != '0 |-> done_beam == group_beam);

  // ---------------------------------------------------------------------------
  // Queues
  // ---------------------------------------------------------------------------
  group_count_fits :
  assert property (@(posedge clk) disable iff (reset) record_take |-> pending_records != 6'd63);

  group_queue_has_room :
  assert property (@(posedge clk) disable iff (reset) done_take |-> group_room);

  group_head_filled :
  assert property (@(posedge clk) disable iff (reset) head_valid == (group_count != '0));

  returned_word_has_a_place :
  assert property (@(posedge clk) disable iff (reset) !(queue_next_valid && queue_returning));

  damaged_head_forced :
  assert property (@(posedge clk) disable iff (reset) group_pop && head_damaged |-> forced);

  hold_queue_has_room :
  assert property (@(posedge clk) disable iff (reset) record_take |-> 32'(hold_count) < HOLD_DEPTH);

  hold_read_of_held_record :
  assert property (@(posedge clk) disable iff (reset) hold_read |-> hold_count != '0);

  prefetch_has_room :
  assert property (@(posedge clk) disable iff (reset) issue_valid |-> prefetch_room);

  lookup_queue_in_step :
  assert property (@(posedge clk) disable iff (reset) lookup_count == prefetch_count);

  lookup_queue_never_full_on_push :
  assert property (@(posedge clk) disable iff (reset)
                   issue_valid |-> 32'(lookup_count) < pmt_coi_pkg::PREFETCH_DEPTH);

endmodule
