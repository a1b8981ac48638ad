// =============================================================================
// rob_model.sv : reference model of the reorder window
// =============================================================================

package rob_model_pkg;
  import pmt_pkg::*;

  localparam int NUM_COUNTERS = 15;
  localparam int WINDOW = ROB_WINDOW;

  typedef enum int {
    WRITTEN,
    DUPLICATE,
    LATE,
    AHEAD,
    OUTSIDE,
    OVERRUN,
    REJOIN_DROP,
    ABORTED,
    SLOT_FLAGGED,
    BEAM_LOST,
    STREAM_RESYNC,
    FREE_ERROR,
    LOG_DROPPED,
    QUEUE_ERROR,
    UNUSED_14
  } counter_e;

  typedef enum int {
    LIVE,
    LOST,
    REJOIN
  } mode_e;

  typedef struct {
    seq_t                      seq;
    logic                      epoch;
    logic [CHANNEL_BLOCKS-1:0] present;
    int                        marks;
    int                        era;
    longint                    offered_at;
  } expect_t;

  function automatic int sdiff(seq_t a, seq_t b);
    return int'(signed'(a - b));
  endfunction

  function automatic seq_t block_ceiling(seq_t value);
    return (value + 31) & ~seq_t'(31);
  endfunction

  class rob_model;
    // Configuration
    int unsigned                      max_jump;
    int unsigned                      timeout;
    int                               quorum;

    // Time base, and the quorum in force at the header lookup
    bit                               synced;
    seq_t                             time_base;
    int                               in_force;
    int                               members;
    int                               carrying;
    bit                               all_lost;
    bit                               provisional;
    bit                               provisional_rules;
    bit                               counting          [   NUM_BEAMS];
    bit                               returning         [   NUM_BEAMS];
    bit                               stray             [   NUM_BEAMS];
    seq_t                             lookup_head;

    // Beams
    seq_t                             head              [   NUM_BEAMS];
    seq_t                             reach             [   NUM_BEAMS];
    bit                               outside_valid     [   NUM_BEAMS];
    seq_t                             outside_seq       [   NUM_BEAMS];
    mode_e                            mode              [   NUM_BEAMS];
    seq_t                             rejoin_at         [   NUM_BEAMS];
    longint                           last_accept       [   NUM_BEAMS];
    bit                               unmoved           [   NUM_BEAMS];
    seq_t                             marks             [   NUM_BEAMS] [        $];
    bit                               jump_valid        [   NUM_BEAMS];
    seq_t                             jump_seq          [   NUM_BEAMS];
    int                               era;
    logic        [CHANNEL_BLOCKS-1:0] slots             [   NUM_BEAMS] [    seq_t];

    // Expected tokens per beam, in order
    expect_t                          expected          [   NUM_BEAMS] [        $];

    // Held buffers outside the window: released and not yet returned, or lost
    // in both queue copies and waiting for the repair
    int                               released_held;
    int                               lost_held;
    bit                               header_buffer;

    int                               counts            [NUM_COUNTERS] [NUM_BEAMS];
    bit                               commit_epoch_valid[   NUM_BEAMS];
    seq_t                             commit_epoch_seq  [   NUM_BEAMS];
    seq_t                             bank_switch_seq   [   NUM_BEAMS];

    function new(int unsigned max_jump, int unsigned timeout, int quorum);
      this.max_jump = max_jump;
      this.timeout  = timeout;
      this.quorum   = (quorum == 0) ? 1 : (quorum > NUM_BEAMS) ? NUM_BEAMS : quorum;
      in_force      = this.quorum;
      foreach (counting[b]) counting[b] = 1;
      synced        = 0;
      time_base     = 0;
      provisional   = 0;
      era           = 0;
      released_held = 0;
      lost_held     = 0;
      for (int b = 0; b < NUM_BEAMS; b++) begin
        head[b]               = 0;
        reach[b]              = 0;
        outside_valid[b]      = 0;
        mode[b]               = LIVE;
        last_accept[b]        = 0;
        unmoved[b]            = 0;
        jump_valid[b]         = 0;
        commit_epoch_valid[b] = 0;
        bank_switch_seq[b]    = 0;
        for (int c = 0; c < NUM_COUNTERS; c++) counts[c][b] = 0;
      end
    endfunction

    function int window_held();
      int held = 0;
      for (int b = 0; b < NUM_BEAMS; b++) begin
        foreach (slots[b][s]) if (slots[b][s] != 0) held++;
      end
      return held;
    endfunction

    // The slot at the head of beam b leaves the window
    function void pass_slot(int b);
      expect_t e;
      e.seq = head[b];
      e.present = slots[b].exists(head[b]) ? slots[b][head[b]] : '0;
      e.era = era;
      e.marks = 0;
      e.offered_at = -1;
      for (int i = marks[b].size() - 1; i >= 0; i--) begin
        if (marks[b][i] == head[b]) begin
          e.marks++;
          marks[b].delete(i);
        end
      end
      e.epoch = e.marks > 0 || (jump_valid[b] && jump_seq[b] == head[b])
          || (commit_epoch_valid[b] && commit_epoch_seq[b] == head[b]);
      if (jump_valid[b] && jump_seq[b] == head[b]) jump_valid[b] = 0;
      if (commit_epoch_valid[b] && commit_epoch_seq[b] == head[b]) commit_epoch_valid[b] = 0;
      if (slots[b].exists(head[b])) slots[b].delete(head[b]);
      if (e.present != 0) released_held++;
      if (e.present != '1) counts[SLOT_FLAGGED][b]++;
      expected[b].push_back(e);
      head[b]    = head[b] + 1;
      unmoved[b] = 0;
      if (mode[b] == REJOIN && sdiff(head[b], rejoin_at[b]) > 0) mode[b] = LIVE;
    endfunction

    // A beam finishes an old epoch until the cycle after the token of the
    // last slot before a resynchronization is first offered
    function bit finishing(int b, longint now);
      int last = -1;
      foreach (expected[b][i]) if (expected[b][i].era != era) last = i;
      if (last < 0) return 0;
      return expected[b][last].offered_at < 0 || expected[b][last].offered_at >= now;
    endfunction

    function bit any_finishing(longint now);
      for (int b = 0; b < NUM_BEAMS; b++) if (finishing(b, now)) return 1;
      return 0;
    endfunction

    // The token on offer, held until it is taken and popped from the queue
    function void offer(int b, seq_t s, longint now);
      if (expected[b].size() > 0 && expected[b][0].seq == s && expected[b][0].offered_at < 0)
        expected[b][0].offered_at = now;
    endfunction

    // A mark is busy until the token of its slot is offered
    function bit mark_free(int b, longint now);
      int busy;
      busy = marks[b].size();
      foreach (expected[b][i]) if (expected[b][i].offered_at < 0) busy += expected[b][i].marks;
      return !finishing(b, now) && busy < 2;
    endfunction

    function void advance_to(int b, seq_t target);
      while (sdiff(target, head[b]) > 0) pass_slot(b);
    endfunction

    function void pass_complete(int b);
      while (slots[b].exists(head[b]) && slots[b][head[b]] == '1) pass_slot(b);
    endfunction

    function void apply_time_base();
      for (int b = 0; b < NUM_BEAMS; b++) begin
        if (synced && sdiff(time_base, head[b]) >= WINDOW) begin
          advance_to(b, time_base - (WINDOW - 1));
          if (sdiff(reach[b], time_base - WINDOW) < 0) reach[b] = time_base - WINDOW;
        end
        pass_complete(b);
      end
    endfunction

    // The time base turns provisional when the last live beam is lost
    function void check_timeouts(longint now);
      bit declared = 0;
      bit live = 0;
      if (!synced || timeout == 0) return;
      for (int b = 0; b < NUM_BEAMS; b++) begin
        if (mode[b] == LIVE && now - last_accept[b] >= longint'(timeout) + 2 * NUM_BEAMS) begin
          mode[b] = LOST;
          counts[BEAM_LOST][b]++;
          declared = 1;
        end
        live |= (mode[b] == LIVE);
      end
      if (declared && !live) provisional = 1;
    endfunction

    // Quorum in force and counting beams at the header lookup: the live beams,
    // or while none is the returning beams, or every beam while there are none
    // of either. A provisional time base with fewer than the quorum of live
    // and returning beams puts the packet under the provisional rules, where
    // the lost beams that are not returning (stray) can move the stream.
    function void sample_quorum(longint now);
      int live = 0;
      check_timeouts(now);
      members = 0;
      for (int c = 0; c < NUM_BEAMS; c++) if (mode[c] == LIVE) live++;
      all_lost = (live == 0);
      carrying = live;
      for (int c = 0; c < NUM_BEAMS; c++) begin
        returning[c] = mode[c] == REJOIN
            && (timeout == 0 || now - last_accept[c] < longint'(timeout));
        stray[c] = mode[c] != LIVE && !returning[c];
        counting[c] = all_lost ? returning[c] : (mode[c] == LIVE);
        members += int'(counting[c]);
        carrying += int'(returning[c]);
      end
      provisional_rules = provisional && carrying < quorum;
      if (members == 0) foreach (counting[c]) counting[c] = 1;
      in_force = (members < quorum) ? members : quorum;
      if (in_force == 0) in_force = 1;
    endfunction

    // Header lookup: a buffer is taken when the slot has none and one is not held
    function void header(int b, int block, seq_t q, longint now);
      sample_quorum(now);
      lookup_head   = head[b];
      header_buffer = 0;
      if (synced && sdiff(q, head[b]) < 0) return;
      if (slots[b].exists(q) && slots[b][q] != 0) return;
      header_buffer = (window_held() + released_held + lost_held) < POOL_BUFFERS;
    endfunction

    // A commit with a new epoch at block cb: the first block of each beam with
    // the new bank starts at slot 32 cb when the beam has not yet sent it, else
    // at the first block boundary from the beam's next slot on
    function void commit(block_t cb);
      for (int b = 0; b < NUM_BEAMS; b++) begin
        seq_t next;
        next = (expected[b].size() > 0) ? expected[b][0].seq : head[b];
        commit_epoch_valid[b] = 1;
        commit_epoch_seq[b] = (sdiff(next, {cb, 5'd0}) <= 0) ? {cb, 5'd0} : block_ceiling(next);
        bank_switch_seq[b] = commit_epoch_seq[b];
      end
    endfunction

    // Every entry queued at a loss in both copies has left once the queue is
    // empty, so the repair has released the lost buffers
    function void queue_drained();
      lost_held = 0;
    endfunction

    // The start after the first resynchronization takes a mark. A later one
    // ends the old epoch and is kept apart from the marks.
    function void resync(seq_t start);
      if (synced) begin
        for (int b = 0; b < NUM_BEAMS; b++) begin
          repeat (WINDOW) pass_slot(b);
          marks[b].delete();
          jump_valid[b] = 1;
          jump_seq[b]   = start;
        end
        era++;
      end else begin
        for (int b = 0; b < NUM_BEAMS; b++) marks[b].push_back(start);
      end
      for (int b = 0; b < NUM_BEAMS; b++) begin
        head[b]          = start;
        reach[b]         = start - 1;
        outside_valid[b] = 0;
        mode[b]          = LIVE;
        unmoved[b]       = 1;
      end
      synced      = 1;
      provisional = 0;
      time_base   = start - 1;
    endfunction

    // End of frame of a packet
    function void packet(int b, int block, seq_t q, bit good, longint now);
      int d;
      bit far_stray;
      check_timeouts(now);
      if (!good) begin
        counts[ABORTED][b]++;
        return;
      end
      if (carrying >= quorum) provisional = 0;

      // Under the provisional rules a stray packet behind its head, or more
      // than a window ahead of a time base that some beam carries, is outside
      d = synced ? sdiff(q, time_base) : 0;
      far_stray = provisional_rules && stray[b] &&
          (sdiff(q, lookup_head) < 0 || (carrying > 0 && d > WINDOW));
      if (!synced || d > int'(max_jump) || d < -int'(max_jump) || far_stray) begin
        bit own_group;
        int needed;
        int agreeing = 0;
        int newest = -(1 << 30);
        outside_valid[b] = 1;
        outside_seq[b] = q;

        // Under the provisional rules a stray beam agrees with the other
        // stray beams, and needs one more of them than the carrying beams
        own_group = provisional_rules && stray[b];
        needed = own_group ? carrying + 1 : in_force;
        for (int c = 0; c < NUM_BEAMS; c++) begin
          if ((own_group ? stray[c] : counting[c]) && outside_valid[c] && sdiff(
                  outside_seq[c], q
              ) <= int'(max_jump) && sdiff(
                  outside_seq[c], q
              ) >= -int'(max_jump)) begin
            agreeing++;
            if (sdiff(outside_seq[c], q) > newest) newest = sdiff(outside_seq[c], q);
          end
        end
        counts[OUTSIDE][b]++;
        if ((own_group || counting[b]) && agreeing >= needed && !any_finishing(now)) begin
          counts[STREAM_RESYNC][b]++;
          resync(block_ceiling(q + newest));
          for (int c = 0; c < NUM_BEAMS; c++) last_accept[c] = now;
        end
        return;
      end

      // Time base: newest sequence within a window of q that the quorum in
      // force of counting beams has reached
      if (sdiff(q, reach[b]) > 0) reach[b] = q;
      for (int step = 0; step <= WINDOW; step++) begin
        seq_t v;
        int   hits = 0;
        v = q - step;
        for (int c = 0; c < NUM_BEAMS; c++) if (counting[c] && sdiff(reach[c], v) >= 0) hits++;
        if (hits >= in_force) begin
          if (sdiff(v, time_base) > 0) begin
            time_base = v;
            for (int c = 0; c < NUM_BEAMS; c++)
            if (!provisional_rules || counting[c]) outside_valid[c] = 0;
          end
          break;
        end
      end

      if (sdiff(q, time_base) > WINDOW) begin
        counts[AHEAD][b]++;
        apply_time_base();
        return;
      end
      // Late packets keep the beam alive until its head first moves after a
      // resynchronization, which put the rest of the old block behind it
      if (sdiff(q, head[b]) < 0) begin
        counts[LATE][b]++;
        if (unmoved[b]) last_accept[b] = now;
        apply_time_base();
        return;
      end

      last_accept[b] = now;
      if (sdiff(q, head[b]) >= WINDOW) advance_to(b, q - (WINDOW - 1));
      if (mode[b] == LOST) begin
        if (!mark_free(b, now)) begin
          counts[REJOIN_DROP][b]++;
          apply_time_base();
          return;
        end
        mode[b]      = (q == block_ceiling(q)) ? LIVE : REJOIN;
        rejoin_at[b] = block_ceiling(q);
        marks[b].push_back(block_ceiling(q));
      end
      if (mode[b] == REJOIN) begin
        if (sdiff(q, rejoin_at[b]) < 0) begin
          counts[REJOIN_DROP][b]++;
          apply_time_base();
          return;
        end
        mode[b] = LIVE;
      end
      if (slots[b].exists(q) && slots[b][q][block]) begin
        counts[DUPLICATE][b]++;
      end else if ((slots[b].exists(q) && slots[b][q] != 0) || header_buffer) begin
        counts[WRITTEN][b]++;
        if (!slots[b].exists(q)) slots[b][q] = '0;
        slots[b][q][block] = 1'b1;
      end else begin
        counts[OVERRUN][b]++;
      end
      apply_time_base();
    endfunction

    function void returned();
      released_held--;
    endfunction

    // A queue entry dropped after a double-bit error: its slot leaves flagged.
    // Its buffer is released at once, or at the repair when both copies are lost.
    function void queue_error(int b, seq_t s, bit beam_known = 1);
      foreach (expected[b][i]) begin
        if (expected[b][i].seq == s) begin
          if (expected[b][i].present == '1) counts[SLOT_FLAGGED][b]++;
          expected[b][i].present = '0;
          counts[QUEUE_ERROR][beam_known?b : 0]++;
          released_held--;
          if (!beam_known) lost_held++;
          return;
        end
      end
      $fatal(1, "dropped slot beam %0d seq %0d is not waiting to leave", b, s);
    endfunction
  endclass

endpackage
