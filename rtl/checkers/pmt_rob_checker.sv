// =============================================================================
// pmt_rob_checker.sv : reorder window assertions
// =============================================================================

module pmt_rob_checker
  import pmt_pkg::*;
(
    input logic                           clk,
    input logic                           reset,
    input logic                           pkt_start,
    input logic                           pkt_word_valid,
    input logic                           pkt_done,
    input logic                           slot_valid,
    input logic                           slot_ready,
    input slot_token_t                    slot_token,
    input logic                           queue_push,
    input logic                           queue_full,
    input logic                           log_overfull,
    input logic                           log_drop,
    input logic                           log_drop_allowed,
    input logic                           decide_drop_overwrite,
    input logic                           backlog_full,
    input logic                           place_valid,
    input logic                           finish,
    input logic                           decide_place,
    input logic                           place_now,
    input logic                           base_settled,
    input logic                           good_packet,
    input logic                           lookup,
    input beam_t                          packet_beam,
    input seq_t                           packet_seq,
    input seq_t                           reach                [NUM_BEAMS],
    input logic        [   NUM_BEAMS-1:0] beam_lost,
    input logic        [   NUM_BEAMS-1:0] beam_returning,
    input logic        [             3:0] resync_beams,
    input logic                           is_outside,
    input seq_t                           time_base,
    input logic                           advance,
    input seq_t                           base_target,
    input logic                           commit_pending,
    input logic                           commit_new_epoch,
    input logic                           current_bank,
    input logic                           queue_valid,
    input logic                           tag_valid,
    input logic                           tag_head_error,
    input logic                           queue_head_error,
    input logic        [POOL_BUFFERS-1:0] held,
    input logic        [POOL_BUFFERS-1:0] queued,
    input logic        [POOL_BUFFERS-1:0] noted,
    input logic        [POOL_BUFFERS-1:0] at_consumer,
    input logic        [POOL_BUFFERS-1:0] held_set,
    input logic        [POOL_BUFFERS-1:0] drop_clear,
    input logic        [POOL_BUFFERS-1:0] free_clear,
    input logic        [POOL_BUFFERS-1:0] discard_clear,
    input logic        [POOL_BUFFERS-1:0] repair_clear,
    input int                             queue_entries,
    input buffer_t                        queue_head_buffer,
    input beam_t                          queue_head_beam,
    input buffer_t                        tag_head_buffer,
    input beam_t                          tag_head_beam,
    input logic                           packet_holds,
    input buffer_t                        packet_buffer,
    input buffer_t                        place_buffer,
    input logic                           window_has_buffer    [NUM_BEAMS][ROB_WINDOW],
    input buffer_t                        window_buffer        [NUM_BEAMS][ROB_WINDOW]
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

  log_fifo_within_depth :
  assert property (@(posedge clk) disable iff (reset) !log_overfull);

  queue_tag_in_step :
  assert property (@(posedge clk) disable iff (reset) tag_valid == queue_valid);

  placement_resolves_before_next_decision :
  assert property (@(posedge clk) disable iff (reset)
      finish && decide_place |-> !place_valid || place_now);

  tag_matches_queue :
  assert property (@(posedge clk) disable iff (reset)
      queue_valid && !queue_head_error && !tag_head_error
      |-> tag_head_buffer == queue_head_buffer && tag_head_beam == queue_head_beam);

  // ---------------------------------------------------------------------------
  // Log events and counts
  // ---------------------------------------------------------------------------
  log_drop_only_where_counted :
  assert property (@(posedge clk) disable iff (reset) log_drop |-> log_drop_allowed);

  decision_drop_counted_before_next :
  assert property (@(posedge clk) disable iff (reset) !decide_drop_overwrite);

  count_backlog_within_range :
  assert property (@(posedge clk) disable iff (reset) !backlog_full);

  // ---------------------------------------------------------------------------
  // Buffer ownership
  // ---------------------------------------------------------------------------
  taken_only_while_free :
  assert property (@(posedge clk) disable iff (reset) (held_set & held) == '0);

  released_only_while_held :
  assert property (@(posedge clk) disable iff (reset)
      ((drop_clear | free_clear | discard_clear | repair_clear) & ~held) == '0);

  released_once :
  assert property (@(posedge clk) disable iff (reset)
      (drop_clear & (free_clear | discard_clear | repair_clear)) == '0
      && (free_clear & (discard_clear | repair_clear)) == '0
      && (discard_clear & repair_clear) == '0);

  // Places of each buffer: packet, placement, window slot, queue, token, pmt_nrm
  int places[POOL_BUFFERS];

  always_comb begin
    for (int f = 0; f < POOL_BUFFERS; f++) begin
      places[f] = int'(queued[f]) + int'(at_consumer[f]);
      places[f] += int'(packet_holds && packet_buffer == buffer_t'(f));
      places[f] += int'(place_valid && place_buffer == buffer_t'(f));
      places[f] += int'(slot_valid && slot_token.has_buffer && slot_token.buffer == buffer_t'(f));
      for (int b = 0; b < NUM_BEAMS; b++) begin
        for (int s = 0; s < ROB_WINDOW; s++) begin
          places[f] += int'(window_has_buffer[b][s] && window_buffer[b][s] == buffer_t'(f));
        end
      end
    end
  end

  logic placed_once;

  always_comb begin
    placed_once = 1'b1;
    for (int f = 0; f < POOL_BUFFERS; f++) begin
      if (places[f] != int'(held[f])) begin
        placed_once = 1'b0;
      end
    end
  end

  held_buffer_in_one_place :
  assert property (@(posedge clk) disable iff (reset) placed_once);

  queue_bitmap_matches_queue :
  assert property (@(posedge clk) disable iff (reset) $countones(queued) == queue_entries);

  noted_buffers_queued :
  assert property (@(posedge clk) disable iff (reset) (noted & ~queued) == '0);

  // ---------------------------------------------------------------------------
  // Time base
  // ---------------------------------------------------------------------------
  quorum_settled_before_decision :
  assert property (@(posedge clk) disable iff (reset) finish && good_packet |-> base_settled);

  // Newest sequence within a window of the packet that the quorum in force of
  // counting beams has reached, from the state at the header lookup
  logic expect_advance;
  seq_t expect_target;

  always_ff @(posedge clk) begin
    if (reset) begin
      expect_advance <= 1'b0;
      expect_target  <= '0;
    end else if (lookup) begin
      logic [NUM_BEAMS-1:0] counts;
      int                   live;
      int                   configured;
      int                   in_force;
      // Live beams, or the returning ones while every beam is lost
      counts = (beam_lost == '1) ? beam_returning : ~beam_lost;
      live   = $countones(counts);
      if (live == 0) begin
        counts = '1;
      end
      configured = (resync_beams == 4'd0) ? 1
          : (int'(resync_beams) > NUM_BEAMS) ? NUM_BEAMS : int'(resync_beams);
      in_force = (live >= configured) ? configured : (live == 0) ? 1 : live;
      expect_advance <= 1'b0;
      for (int step = ROB_WINDOW; step >= 0; step--) begin
        seq_t candidate;
        int   reached;
        candidate = packet_seq - seq_t'(step);
        reached   = 0;
        for (int b = 0; b < NUM_BEAMS; b++) begin
          reached += int'(counts[b]
              && (beam_t'(b) == packet_beam || signed'(reach[b] - candidate) >= 0));
        end
        if (reached >= in_force && signed'(candidate - time_base) > 0) begin
          expect_advance <= 1'b1;
          expect_target  <= candidate;
        end
      end
    end
  end

  time_base_steps_by_quorum_in_force :
  assert property (@(posedge clk) disable iff (reset)
      finish && good_packet && !is_outside |-> advance == expect_advance
      && (!advance || base_target == expect_target));

  // ---------------------------------------------------------------------------
  // Epoch start at a commit
  // ---------------------------------------------------------------------------
  // A commit with a new epoch owes every beam an epoch start on its first slot
  // of the new bank at a block boundary
  logic                 pending_seen;
  logic                 owed_bank;
  logic [NUM_BEAMS-1:0] owed;
  logic                 owed_here;

  assign owed_here = owed[slot_token.beam] && slot_token.seq[SAMPLE_INDEX_W-1:0] == '0
      && slot_token.bank == owed_bank;

  always_ff @(posedge clk) begin
    if (reset) begin
      pending_seen <= 1'b0;
      owed_bank    <= 1'b0;
      owed         <= '0;
    end else begin
      pending_seen <= commit_pending;
      if (slot_valid && slot_ready && owed_here) begin
        owed[slot_token.beam] <= 1'b0;
      end
      if (commit_pending && !pending_seen && commit_new_epoch) begin
        owed      <= '1;
        owed_bank <= !current_bank;
      end
    end
  end

  commit_epoch_on_first_new_block :
  assert property (@(posedge clk) disable iff (reset)
      slot_valid && slot_ready && owed_here |-> slot_token.epoch_start);

  // ---------------------------------------------------------------------------
  // Bank changes at block boundaries only
  // ---------------------------------------------------------------------------
  logic [NUM_BEAMS-1:0] bank_seen;
  logic [NUM_BEAMS-1:0] last_bank;

  always_ff @(posedge clk) begin
    if (reset) begin
      bank_seen <= '0;
      last_bank <= '0;
    end else if (slot_valid && slot_ready) begin
      bank_seen[slot_token.beam] <= 1'b1;
      last_bank[slot_token.beam] <= slot_token.bank;
    end
  end

  bank_kept_within_block :
  assert property (@(posedge clk) disable iff (reset)
      slot_valid && slot_ready && bank_seen[slot_token.beam] && !slot_token.epoch_start
      && slot_token.seq[SAMPLE_INDEX_W-1:0] != '0 |-> slot_token.bank == last_bank[slot_token.beam]);

endmodule
