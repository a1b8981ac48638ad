// =============================================================================
// pmt_coi_checker.sv : port, offer and stream rules of pmt_coi
// =============================================================================

module pmt_coi_checker
  import pmt_pkg::*;
#(
    parameter  int COUNT_QUEUE_DEPTH = 16,
    parameter  int CREDIT_W          = 6,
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
    input logic                               count_push,
    input logic           [COUNT_QUEUE_W-1:0] count_queue_count,
    input logic                               count_room,
    input logic                               chain_push,
    input logic                               chain_room,
    input logic                               log_push,
    input logic                               log_room,
    input logic           [              1:0] record_in_credit,
    input logic signed    [     CREDIT_W-1:0] credits,
    input logic                               record_sent,
    input logic                               credit_held,
    input logic                               queue_short,
    input logic                               wait_over,
    input logic                               tvalid,
    input logic                               tready,
    input logic           [             63:0] tdata,
    input logic                               tlast
);

  // ---------------------------------------------------------------------------
  // Inputs from clustering
  // ---------------------------------------------------------------------------
  // ready follows reset one cycle later, and the clear always outlasts that
  ready_closed_in_reset :
  assert property (@(posedge clk) reset |=> !record_ready && !offer_ready);

  ready_outside_reset_and_clear :
  assert property (@(posedge clk) disable iff (reset)
                   record_ready == !clearing && offer_ready == record_ready);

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

  // ---------------------------------------------------------------------------
  // Counters and records towards the host ring
  // ---------------------------------------------------------------------------
  count_queue_has_room :
  assert property (@(posedge clk) disable iff (reset)
                   count_push |-> 32'(count_queue_count) < COUNT_QUEUE_DEPTH);

  // The counter queues leave in_ready open to the pipeline, which is gated
  // ahead of them, so a push never meets a full queue
  count_queue_never_full_on_push :
  assert property (@(posedge clk) disable iff (reset) count_push |-> count_room);

  chain_queue_never_full_on_push :
  assert property (@(posedge clk) disable iff (reset) chain_push |-> chain_room);

  log_queue_push_only_with_room :
  assert property (@(posedge clk) disable iff (reset) log_push |-> log_room);

  // ---------------------------------------------------------------------------
  // Credits for the host ring FIFO
  // ---------------------------------------------------------------------------
  // Five records between the map read and pmt_dma, and two credits on their
  // way back, are all the count can owe
  localparam int CREDIT_FLOOR = -7;

  no_credit_to_clustering :
  assert property (@(posedge clk) disable iff (reset) record_in_credit == '0);

  credits_bounded :
  assert property (@(posedge clk) disable iff (reset)
                   int'(credits) <= RECORD_CREDITS && int'(credits) >= CREDIT_FLOOR);

  record_sent_on_credit :
  assert property (@(posedge clk) disable iff (reset)
                   record_sent |-> credit_held || queue_short || wait_over);

  record_sent_without_credit :
  cover property (@(posedge clk) disable iff (reset) record_sent && !credit_held);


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
