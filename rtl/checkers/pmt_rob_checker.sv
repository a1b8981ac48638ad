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
    input logic        [            15:0] max_jump,
    input logic        [            31:0] beam_timeout,
    input seq_t                           head                 [NUM_BEAMS],
    input logic        [COUNTER_ID_W-1:0] decide_counter,
    input logic                           decide_log_valid,
    input logic        [             7:0] decide_log_code,
    input logic        [            31:0] decide_log_info,
    input logic                           lost_declared,
    input beam_t                          lost_beam,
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
  // Packet decisions
  // ---------------------------------------------------------------------------
  localparam logic [COUNTER_ID_W-1:0] COUNT_WRITTEN = 8'd0;
  localparam logic [COUNTER_ID_W-1:0] COUNT_DUPLICATE = 8'd1;
  localparam logic [COUNTER_ID_W-1:0] COUNT_LATE = 8'd2;
  localparam logic [COUNTER_ID_W-1:0] COUNT_OUTSIDE = 8'd4;
  localparam logic [COUNTER_ID_W-1:0] COUNT_OVERRUN = 8'd5;
  localparam logic [COUNTER_ID_W-1:0] COUNT_REJOIN_DROP = 8'd6;
  localparam logic [7:0] LOG_STREAM_RESYNC = 8'd3;
  localparam logic [7:0] LOG_BEAM_REJOIN = 8'd5;

  logic decided;
  logic decided_outside;
  logic accepted;
  logic resync_logged;
  logic rejoin_logged;

  assign decided = finish && good_packet;
  assign decided_outside = decide_counter == COUNT_OUTSIDE;
  assign accepted = decide_counter == COUNT_WRITTEN || decide_counter == COUNT_DUPLICATE
      || decide_counter == COUNT_OVERRUN || decide_counter == COUNT_REJOIN_DROP;
  assign resync_logged = decide_log_valid && decide_log_code == LOG_STREAM_RESYNC;
  assign rejoin_logged = decide_log_valid && decide_log_code == LOG_BEAM_REJOIN;

  // ---------------------------------------------------------------------------
  // Time base
  // ---------------------------------------------------------------------------
  quorum_settled_before_decision :
  assert property (@(posedge clk) disable iff (reset) finish && good_packet |-> base_settled);

  // Outside records, cleared by a move of T or a resynchronization
  logic                 have_base;
  logic                 record_valid   [NUM_BEAMS];
  seq_t                 record_seq     [NUM_BEAMS];
  logic [NUM_BEAMS-1:0] record_clears;
  logic [NUM_BEAMS-1:0] closing;

  // Provisional time base after an outage of every beam
  logic                 outage;
  logic                 expect_carried;

  // Expected outcome of the packet, from the state at the header lookup
  logic                 expect_advance;
  seq_t                 expect_target;
  logic                 expect_outside;
  logic                 expect_quorum;
  seq_t                 expect_start;

  always_ff @(posedge clk) begin
    if (reset) begin
      expect_advance <= 1'b0;
      expect_target  <= '0;
      expect_outside <= 1'b0;
      expect_quorum  <= 1'b0;
      expect_start   <= '0;
      expect_carried <= 1'b0;
      record_clears  <= '0;
    end else if (lookup) begin
      logic        [NUM_BEAMS-1:0] counts;
      logic        [NUM_BEAMS-1:0] carrying;
      logic        [NUM_BEAMS-1:0] voters;
      logic                        all_lost;
      logic                        provisional;
      logic                        second_group;
      int                          live;
      int                          carried;
      int                          configured;
      int                          in_force;
      int                          needed;
      int                          agreeing;
      logic signed [    SEQ_W-1:0] limit;
      logic signed [    SEQ_W-1:0] offset;
      logic signed [    SEQ_W-1:0] newest;

      // Live beams, or the returning ones while every beam is lost
      all_lost = beam_lost == '1;
      counts   = all_lost ? beam_returning : ~beam_lost;
      live     = $countones(counts);
      if (live == 0) begin
        counts = '1;
      end
      configured = (resync_beams == 4'd0) ? 1
          : (int'(resync_beams) > NUM_BEAMS) ? NUM_BEAMS : int'(resync_beams);
      in_force = (live >= configured) ? configured : (live == 0) ? 1 : live;
      limit = signed'({16'd0, max_jump});

      // Newest sequence within a window that the quorum in force has reached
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

      // Provisional rules while fewer than Q beams carry T
      carrying     = ~beam_lost | beam_returning;
      carried      = $countones(carrying);
      provisional  = (outage || all_lost) && carried < configured;
      second_group = provisional && !carrying[packet_beam];
      expect_carried <= carried >= configured;

      offset = signed'(packet_seq - time_base);
      expect_outside <= !have_base || offset > limit || offset < -limit
          || (second_group && signed'(packet_seq - head[packet_beam]) < 0)
          || (second_group && carried != 0 && offset > ROB_WINDOW);

      // Consistent outside records
      if (second_group) begin
        voters = ~carrying;
        needed = carried + 1;
      end else begin
        voters = counts[packet_beam] ? counts : '0;
        needed = in_force;
      end
      agreeing = 0;
      newest   = '0;
      for (int b = 0; b < NUM_BEAMS; b++) begin
        offset = signed'(record_seq[b] - packet_seq);
        if (voters[b] && beam_t'(b) == packet_beam) begin
          agreeing++;
        end else if (voters[b] && record_valid[b] && offset <= limit && offset >= -limit) begin
          agreeing++;
          newest = (offset > newest) ? offset : newest;
        end
      end
      expect_quorum <= agreeing >= needed;
      expect_start  <= (packet_seq + seq_t'(newest) + seq_t'(BLOCK_SPECTRA - 1))
          & ~seq_t'(BLOCK_SPECTRA - 1);
      record_clears <= provisional ? counts : '1;
    end
  end

  // Set in every cycle in which every beam is lost. beam_lost falls a cycle
  // after a resynchronization, so one made during an outage of every beam
  // leaves the time base provisional until the next good packet.
  always_ff @(posedge clk) begin
    if (reset) begin
      outage <= 1'b0;
    end else if (beam_lost == '1) begin
      outage <= 1'b1;
    end else if (decided && (resync_logged || expect_carried)) begin
      outage <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (reset) begin
      have_base <= 1'b0;
      for (int b = 0; b < NUM_BEAMS; b++) begin
        record_valid[b] <= 1'b0;
        record_seq[b]   <= '0;
      end
    end else if (decided) begin
      if (resync_logged) begin
        have_base <= 1'b1;
        for (int b = 0; b < NUM_BEAMS; b++) begin
          record_valid[b] <= 1'b0;
        end
      end else if (decided_outside) begin
        record_valid[packet_beam] <= 1'b1;
        record_seq[packet_beam]   <= packet_seq;
      end else if (advance) begin
        for (int b = 0; b < NUM_BEAMS; b++) begin
          if (record_clears[b]) begin
            record_valid[b] <= 1'b0;
          end
        end
      end
    end
  end

  time_base_steps_by_quorum_in_force :
  assert property (@(posedge clk) disable iff (reset)
      finish && good_packet && !is_outside |-> advance == expect_advance
      && (!advance || base_target == expect_target));

  outside_by_first_case :
  assert property (@(posedge clk) disable iff (reset) decided |-> decided_outside == expect_outside);

  resync_by_consistent_beams :
  assert property (@(posedge clk) disable iff (reset)
      decided |-> resync_logged == (expect_outside && expect_quorum && closing == '0)
      && (!resync_logged || decide_log_info == expect_start));

  // ---------------------------------------------------------------------------
  // Epoch marks and rejoin
  // ---------------------------------------------------------------------------
  // Starts still to be sent per beam: the first resynchronization and rejoin
  // slots. A mark is free again in the cycle in which its token is offered,
  // ready or not.
  logic                  mark_valid [NUM_BEAMS] [2];
  seq_t                  mark_seq   [NUM_BEAMS] [2];
  seq_t                  closing_end[NUM_BEAMS];
  logic  [NUM_BEAMS-1:0] reopening;
  seq_t                  restart_seq[NUM_BEAMS];
  seq_t                  resync_seq;
  logic  [NUM_BEAMS-1:0] lost_state;
  logic                  held_back;
  logic                  fresh;
  beam_t                 token_beam;

  assign fresh      = slot_valid && !held_back;
  assign token_beam = slot_token.beam;

  // Evaluated only where the properties need them, to keep the checker cheap
  function automatic logic [1:0] token_hits();
    for (int i = 0; i < 2; i++) begin
      token_hits[i] = mark_valid[token_beam][i] && mark_seq[token_beam][i] == slot_token.seq;
    end
  endfunction

  function automatic logic token_passes_mark();
    token_passes_mark = 1'b0;
    for (int i = 0; i < 2; i++) begin
      token_passes_mark |= mark_valid[token_beam][i]
          && signed'(slot_token.seq - mark_seq[token_beam][i]) > 0;
    end
  endfunction

  // A mark whose token is offered in this cycle is already free
  function automatic logic marks_full();
    logic [1:0] leaving;
    int         used;
    leaving = (fresh && token_beam == packet_beam) ? token_hits() : '0;
    used    = 0;
    for (int i = 0; i < 2; i++) begin
      used += int'(mark_valid[packet_beam][i] && !leaving[i]);
    end
    return closing[packet_beam] || used == 2;
  endfunction

  always_ff @(posedge clk) begin
    if (reset) begin
      held_back  <= 1'b0;
      closing    <= '0;
      reopening  <= '0;
      lost_state <= '0;
      resync_seq <= '0;
      for (int b = 0; b < NUM_BEAMS; b++) begin
        closing_end[b] <= '0;
        restart_seq[b] <= '0;
        for (int i = 0; i < 2; i++) begin
          mark_valid[b][i] <= 1'b0;
          mark_seq[b][i]   <= '0;
        end
      end
    end else begin
      held_back <= slot_valid && !slot_ready;

      // Token offered
      if (fresh) begin
        logic [1:0] hit;
        hit = token_hits();
        reopening[token_beam] <= 1'b0;
        for (int i = 0; i < 2; i++) begin
          if (hit[i]) begin
            mark_valid[token_beam][i] <= 1'b0;
          end
        end
        // Marks past the end of the old epoch are never sent
        if (closing[token_beam] && slot_token.seq == closing_end[token_beam]) begin
          closing[token_beam]     <= 1'b0;
          reopening[token_beam]   <= 1'b1;
          restart_seq[token_beam] <= resync_seq;
          for (int i = 0; i < 2; i++) begin
            mark_valid[token_beam][i] <= 1'b0;
          end
        end
      end

      // Loss declared
      if (lost_declared) begin
        lost_state[lost_beam] <= 1'b1;
      end

      // Rejoin mark in a free mark
      if (decided && rejoin_logged) begin
        logic first_free;
        first_free = !mark_valid[packet_beam][0]
            || (fresh && token_beam == packet_beam && mark_seq[packet_beam][0] == slot_token.seq);
        lost_state[packet_beam] <= 1'b0;
        if (first_free) begin
          mark_valid[packet_beam][0] <= 1'b1;
          mark_seq[packet_beam][0]   <= decide_log_info;
        end else begin
          mark_valid[packet_beam][1] <= 1'b1;
          mark_seq[packet_beam][1]   <= decide_log_info;
        end
      end

      // Resynchronization
      if (decided && resync_logged) begin
        lost_state <= '0;
        resync_seq <= decide_log_info;
        for (int b = 0; b < NUM_BEAMS; b++) begin
          if (!have_base) begin
            mark_valid[b][0] <= 1'b1;
            mark_seq[b][0]   <= decide_log_info;
            mark_valid[b][1] <= 1'b0;
          end else begin
            closing[b]     <= 1'b1;
            closing_end[b] <= head[b] + seq_t'(ROB_WINDOW - 1);
          end
        end
      end
    end
  end

  epoch_start_at_each_mark :
  assert property (@(posedge clk) disable iff (reset)
      fresh |-> !token_passes_mark() && (token_hits() == '0 || slot_token.epoch_start)
      && (!reopening[token_beam] || slot_token.seq == restart_seq[token_beam]
      && slot_token.epoch_start));

  rejoin_exactly_while_mark_free :
  assert property (@(posedge clk) disable iff (reset)
      decided && (rejoin_logged || lost_state[packet_beam] && accepted)
      |-> lost_state[packet_beam] && accepted && rejoin_logged == !marks_full()
      && (rejoin_logged || decide_counter == COUNT_REJOIN_DROP));

  // ---------------------------------------------------------------------------
  // Beam timeout
  // ---------------------------------------------------------------------------
  // A LATE packet counts while its beam's head still lies at N of the last
  // resynchronization, because heads only move forward
  logic [31:0] clock_count;
  logic [31:0] accepted_at [NUM_BEAMS];
  logic        late_kept;

  assign late_kept = decide_counter == COUNT_LATE && head[packet_beam] == resync_seq;

  always_ff @(posedge clk) begin
    if (reset) begin
      clock_count <= '0;
      for (int b = 0; b < NUM_BEAMS; b++) begin
        accepted_at[b] <= '0;
      end
    end else begin
      clock_count <= clock_count + 1'b1;
      if (decided && (accepted || late_kept)) begin
        accepted_at[packet_beam] <= clock_count;
      end
      if (decided && resync_logged) begin
        for (int b = 0; b < NUM_BEAMS; b++) begin
          accepted_at[b] <= clock_count;
        end
      end
    end
  end

  lost_only_after_timeout :
  assert property (@(posedge clk) disable iff (reset)
      lost_declared |-> have_base && beam_timeout != '0
      && clock_count - accepted_at[lost_beam] >= beam_timeout);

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

  // Every epoch start is a mark, the start of a new epoch or a commit's
  epoch_start_only_where_due :
  assert property (@(posedge clk) disable iff (reset)
      fresh && slot_token.epoch_start |-> token_hits() != '0 || reopening[token_beam]
      || owed_here);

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
