// =============================================================================
// pmt_rob_checker.sv : reorder window assertions
// =============================================================================

module pmt_rob_checker
  import pmt_pkg::*;
(
    input logic        clk,
    input logic        reset,
    input logic        pkt_start,
    input logic        pkt_word_valid,
    input logic        pkt_done,
    input logic        slot_valid,
    input logic        slot_ready,
    input slot_token_t slot_token,
    input logic        queue_push,
    input logic        queue_full,
    input logic        free_list_overfull,
    input logic        log_overfull,
    input logic        place_valid,
    input logic        finish,
    input logic        decide_place,
    input logic        place_now,
    input logic        base_settled,
    input logic        good_packet,
    input logic        queue_valid,
    input logic        tag_valid,
    input logic        pool_rebuild,
    input logic        buffers_outside,
    input logic        window_has_buffer [NUM_BEAMS][ROB_WINDOW]
);

  // ---------------------------------------------------------------------------
  // Exactly once, in sequence order per beam
  // ---------------------------------------------------------------------------
  logic started  [NUM_BEAMS];
  seq_t expected [NUM_BEAMS];
  logic in_order;

  assign in_order = slot_token.epoch_start
      || (started[slot_token.beam] && slot_token.seq == expected[slot_token.beam]);

  always_ff @(posedge clk) begin
    if (reset) begin
      for (int b = 0; b < NUM_BEAMS; b++) begin
        started[b]  <= 1'b0;
        expected[b] <= '0;
      end
    end else if (slot_valid && slot_ready) begin
      started[slot_token.beam]  <= 1'b1;
      expected[slot_token.beam] <= slot_token.seq + 1'b1;
    end
  end

  slot_exactly_once_in_order :
  assert property (@(posedge clk) disable iff (reset) slot_valid && slot_ready |-> in_order);

  // ---------------------------------------------------------------------------
  // Token handshake
  // ---------------------------------------------------------------------------
  slot_held_until_taken :
  assert property (@(posedge clk) disable iff (reset)
      slot_valid && !slot_ready |=> slot_valid && $stable(
      slot_token
  ));

  slot_buffer_matches_present :
  assert property (@(posedge clk) disable iff (reset)
      slot_valid |-> slot_token.has_buffer == (slot_token.present != '0));

  // ---------------------------------------------------------------------------
  // Packet order from ingest
  // ---------------------------------------------------------------------------
  packet_events_apart :
  assert property (@(posedge clk) disable iff (reset)
      !(pkt_start && pkt_done) && !(pkt_start && pkt_word_valid) && !(pkt_done && pkt_word_valid));

  // ---------------------------------------------------------------------------
  // Queue and placement
  // ---------------------------------------------------------------------------
  queue_never_overflows :
  assert property (@(posedge clk) disable iff (reset) queue_push |-> !queue_full);

  free_list_within_pool :
  assert property (@(posedge clk) disable iff (reset) !free_list_overfull);

  log_fifo_within_depth :
  assert property (@(posedge clk) disable iff (reset) !log_overfull);

  queue_tag_in_step :
  assert property (@(posedge clk) disable iff (reset) tag_valid == queue_valid);

  placement_resolves_before_next_decision :
  assert property (@(posedge clk) disable iff (reset)
      finish && decide_place |-> !place_valid || place_now);

  // ---------------------------------------------------------------------------
  // Pool rebuild
  // ---------------------------------------------------------------------------
  logic window_holds;

  always_comb begin
    window_holds = 1'b0;
    for (int b = 0; b < NUM_BEAMS; b++) begin
      for (int s = 0; s < ROB_WINDOW; s++) begin
        window_holds |= window_has_buffer[b][s];
      end
    end
  end

  rebuild_only_with_no_buffer_held :
  assert property (@(posedge clk) disable iff (reset)
      pool_rebuild |-> !buffers_outside && !window_holds && !place_valid);

  // ---------------------------------------------------------------------------
  // Time base
  // ---------------------------------------------------------------------------
  quorum_settled_before_decision :
  assert property (@(posedge clk) disable iff (reset) finish && good_packet |-> base_settled);

endmodule
