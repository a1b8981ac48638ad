// =============================================================================
// pmt_coi_checker.sv : queue, offer and stream rules of pmt_coi
// =============================================================================

module pmt_coi_checker
  import pmt_pkg::*;
#(
    parameter  int HOLD_DEPTH        = 256,
    parameter  int COUNT_QUEUE_DEPTH = 8,
    localparam int HOLD_COUNT_W      = $clog2(HOLD_DEPTH) + 1,
    localparam int COUNT_QUEUE_W     = $clog2(COUNT_QUEUE_DEPTH + 1)
) (
    input logic                               clk,
    input logic                               reset,
    input logic                               clearing,
    input logic                               record_valid,
    input logic                               record_ready,
    input beam_t                              record_beam,
    input seq_t                               record_peak_seq,
    input logic           [             15:0] record_peak_trial,
    input logic           [              7:0] record_width_index,
    input logic           [             15:0] record_snr,
    input logic                               record_triggered,
    input logic                               offer_valid,
    input logic                               offer_ready,
    input trigger_offer_t                     offer,
    input logic                               mark_valid,
    input logic                               block_done,
    input beam_t                              done_beam,
    input logic                               group_room,
    input logic           [              5:0] pending_records,
    input logic           [ HOLD_COUNT_W-1:0] hold_count,
    input logic                               hold_read,
    input logic                               issue_valid,
    input logic                               prefetch_room,
    input logic                               count_push,
    input logic           [COUNT_QUEUE_W-1:0] count_queue_count,
    input logic                               map_result_valid,
    input logic                               lookup_stage_valid,
    input logic                               out_valid,
    input logic                               out_continuation,
    input logic                               out_triggered,
    input logic                               tvalid,
    input logic                               tready,
    input logic           [             63:0] tdata,
    input logic                               tlast
);

  logic record_take;
  logic done_take;

  assign record_take = record_valid && record_ready;
  assign done_take   = block_done && !reset && !clearing;

  // ---------------------------------------------------------------------------
  // Inputs from clustering
  // ---------------------------------------------------------------------------
  ready_outside_reset_and_clear :
  assert property (@(posedge clk) record_ready == (!reset && !clearing) && offer_ready == record_ready);

  nothing_during_clear :
  assert property (@(posedge clk) disable iff (reset)
                   clearing |-> !record_valid && !offer_valid && !mark_valid && !block_done);

  offer_has_its_record :
  assert property (@(posedge clk) disable iff (reset || clearing)
                   offer_valid |-> record_valid && record_triggered &&
                   record_beam == offer.beam && record_peak_seq == offer.peak_seq &&
                   record_peak_trial == 16'(offer.peak_trial) &&
                   record_width_index == 8'(offer.width_index) && record_snr == offer.snr);

  triggered_record_has_offer :
  assert property (@(posedge clk) disable iff (reset || clearing)
                   record_valid && record_triggered |-> offer_valid);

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

  hold_queue_has_room :
  assert property (@(posedge clk) disable iff (reset) record_take |-> 32'(hold_count) < HOLD_DEPTH);

  hold_read_of_held_record :
  assert property (@(posedge clk) disable iff (reset) hold_read |-> hold_count != '0);

  prefetch_has_room :
  assert property (@(posedge clk) disable iff (reset) issue_valid |-> prefetch_room);

  count_queue_has_room :
  assert property (@(posedge clk) disable iff (reset)
                   count_push |-> 32'(count_queue_count) < COUNT_QUEUE_DEPTH);
  map_result_in_step :
  assert property (@(posedge clk) disable iff (reset) map_result_valid |-> lookup_stage_valid);

  // ---------------------------------------------------------------------------
  // Records towards the host ring
  // ---------------------------------------------------------------------------
  continuation_never_triggers :
  assert property (@(posedge clk) disable iff (reset) out_valid && out_continuation |-> !out_triggered);

  // ---------------------------------------------------------------------------
  // Trigger stream
  // ---------------------------------------------------------------------------
  tvalid_low_in_reset :
  assert property (@(posedge clk) reset |-> !tvalid);

  beat_held_until_taken :
  assert property (@(posedge clk) disable iff (reset) tvalid && !tready |=> tvalid && $stable(
      tdata
  ) && $stable(
      tlast
  ));

endmodule
