// =============================================================================
// pmt_rob_emit.sv : slot tokens in sequence order per beam
// =============================================================================

module pmt_rob_emit
  import pmt_pkg::*;
  import pmt_rob_pkg::*;
(
    input  logic                             clk,
    input  logic                             reset,
    // Window
    input  logic                             synced,
    input  seq_t                             walk_seq        [NUM_BEAMS],
    input  logic                             walk_jump       [NUM_BEAMS],
    input  seq_t                             head_seq        [NUM_BEAMS],
    input  logic                             resync_fire,
    input  logic                             resync_first,
    input  seq_t                             resync_start,
    input  logic                             rejoin_fire,
    input  beam_t                            rejoin_beam,
    input  seq_t                             rejoin_seq,
    output logic                             emit_jumping,
    output logic        [     NUM_BEAMS-1:0] rejoin_blocked,
    // Data queue
    input  logic                             queue_push,
    input  beam_t                            queue_push_beam,
    input  logic                             queue_valid,
    input  beam_t                            queue_beam,
    input  seq_t                             queue_seq,
    input  buffer_t                          queue_buffer,
    input  logic        [CHANNEL_BLOCKS-1:0] queue_present,
    input  logic                             queue_epoch,
    input  logic                             queue_error,
    input  beam_t                            queue_tag_beam,
    input  logic                             queue_tag_error,
    input  logic                             discard_ready,
    output logic                             queue_pop,
    output logic                             queue_discard,
    // Repair after an entry lost in both copies
    input  logic                             entry_lost,
    input  logic                             noted_leave,
    input  logic                             repair,
    // Commit
    input  logic                             commit_pending,
    input  block_t                           commit_block,
    input  logic                             commit_new_epoch,
    input  logic                             current_bank,
    output logic                             commit_passed,
    // Tokens
    output logic                             token_valid,
    output slot_token_t                      token,
    input  logic                             token_ready,
    // Flagged slot count
    output logic                             flagged_valid,
    output beam_t                            flagged_beam,
    input  logic                             flagged_taken
);

  localparam int WINDOW = ROB_WINDOW;

  // ---------------------------------------------------------------------------
  // State per beam
  // ---------------------------------------------------------------------------
  seq_t                  emit          [NUM_BEAMS];
  logic                  jump          [NUM_BEAMS];
  seq_t                  jump_end      [NUM_BEAMS];
  logic                  jump_epoch    [NUM_BEAMS];
  logic                  emit_parity   [NUM_BEAMS];
  logic                  marker_valid  [NUM_BEAMS];
  seq_t                  marker_seq    [NUM_BEAMS];
  logic                  spare_valid   [NUM_BEAMS];
  seq_t                  spare_seq     [NUM_BEAMS];
  logic  [   BUFFER_W:0] queued        [NUM_BEAMS];
  logic  [   BUFFER_W:0] noted         [NUM_BEAMS];
  seq_t                  next_start;
  logic                  passed_sent;
  logic                  commit_seen;
  logic  [NUM_BEAMS-1:0] epoch_owed    [        2];
  logic  [NUM_BEAMS-1:0] holding_old;

  // ---------------------------------------------------------------------------
  // Choice of the next token
  // ---------------------------------------------------------------------------
  logic                  load;
  logic                  data_ready;
  logic  [NUM_BEAMS-1:0] eligible;
  logic  [NUM_BEAMS-1:0] grant;
  logic                  flag_go;
  beam_t                 flag_beam;
  logic                  data_go;
  logic                  data_complete;

  assign load = !token_valid || token_ready;
  assign data_complete = &queue_present;

  always_comb begin
    for (int c = 0; c < NUM_BEAMS; c++) begin
      logic at_end;
      logic left_window;
      logic clear_of_queue;
      at_end = jump[c] && emit[c] == jump_end[c];
      left_window = (jump[c] && !walk_jump[c]) || emit[c] != walk_seq[c];
      clear_of_queue = (queued[c] == '0) || (queue_valid && !queue_error && queue_beam == beam_t'(c)
          && (queue_seq != emit[c] || queue_epoch != emit_parity[c]));
      eligible[c] = synced && !at_end && left_window && clear_of_queue;
    end
  end

  assign data_ready = queue_valid && !queue_error && emit[queue_beam] == queue_seq
      && queue_epoch == emit_parity[queue_beam]
      && !(jump[queue_beam] && emit[queue_beam] == jump_end[queue_beam]);
  assign data_go = load && data_ready && (data_complete || !flagged_valid);
  assign flag_go = load && !data_ready && |eligible && !flagged_valid;
  assign queue_discard = queue_valid && queue_error && discard_ready;
  assign queue_pop = data_go || queue_discard;

  pmt_rr_arb #(
      .N(NUM_BEAMS)
  ) u_flag_arbiter (
      .clk    (clk),
      .reset  (reset),
      .request(eligible),
      .accept (flag_go),
      .grant  (grant)
  );

  // One-hot grant, encoded as an OR of masked indices
  always_comb begin
    flag_beam = '0;
    for (int c = 0; c < NUM_BEAMS; c++) begin
      flag_beam |= grant[c] ? beam_t'(c) : '0;
    end
  end

  // ---------------------------------------------------------------------------
  // Token fields
  // ---------------------------------------------------------------------------
  beam_t pick_beam;
  seq_t  pick_seq;
  logic  pick_epoch;
  logic  pick_bank;

  assign pick_beam = data_go ? queue_beam : flag_beam;
  assign pick_seq  = emit[pick_beam];

  // Epoch and bank of every beam's next slot, so only one bit is selected
  logic                 commit_rise;
  logic [NUM_BEAMS-1:0] mid_block;
  logic [NUM_BEAMS-1:0] at_commit_block;
  logic [NUM_BEAMS-1:0] keep_old;
  logic [NUM_BEAMS-1:0] marker_hit;
  logic [NUM_BEAMS-1:0] spare_hit;
  logic [NUM_BEAMS-1:0] bank_epoch;
  logic [NUM_BEAMS-1:0] epoch_hit;
  logic [NUM_BEAMS-1:0] slot_bank;

  assign commit_rise = commit_pending && !commit_seen;

  // A block that a beam has begun when the commit arrives keeps the old bank
  // to its end, so that the new bank never starts in the middle of a block.
  // A commit with a new epoch owes each beam an epoch start on its first block
  // of the new bank. The debt is kept per bank and beam until that slot leaves.
  always_comb begin
    for (int c = 0; c < NUM_BEAMS; c++) begin
      block_t block;
      logic   new_bank;
      logic   owed;
      block = emit[c][SEQ_W-1:SAMPLE_INDEX_W];
      mid_block[c] = emit[c][SAMPLE_INDEX_W-1:0] != '0;
      at_commit_block[c] = signed'(block - commit_block) >= 0;
      keep_old[c] = (holding_old[c] || commit_rise) && mid_block[c];
      new_bank = commit_pending && at_commit_block[c] && !keep_old[c];
      slot_bank[c] = new_bank ? !current_bank : current_bank;
      owed = epoch_owed[slot_bank[c]][c] || (commit_rise && commit_new_epoch && new_bank);
      bank_epoch[c] = owed && emit[c][SAMPLE_INDEX_W-1:0] == '0;
      marker_hit[c] = marker_valid[c] && marker_seq[c] == emit[c];
      spare_hit[c] = spare_valid[c] && spare_seq[c] == emit[c];
      epoch_hit[c] = jump_epoch[c] || marker_hit[c] || spare_hit[c] || bank_epoch[c];
    end
  end

  assign pick_epoch = epoch_hit[pick_beam];
  assign pick_bank  = slot_bank[pick_beam];

  // ---------------------------------------------------------------------------
  // Commit passage
  // ---------------------------------------------------------------------------
  logic all_passed;

  always_comb begin
    all_passed = 1'b1;
    for (int c = 0; c < NUM_BEAMS; c++) begin
      if (synced && (sdiff(emit[c], {commit_block, SAMPLE_INDEX_W'(0)}) <= 0 || keep_old[c])) begin
        all_passed = 1'b0;
      end
    end
  end

  // The pulse leaves from a flop, a cycle after the last beam passed, so that
  // no path runs from the commit ports straight to commit_passed
  logic passed_now;

  assign passed_now = commit_pending && !passed_sent && all_passed;

  // ---------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (reset) begin
      token_valid   <= 1'b0;
      token         <= '0;
      flagged_valid <= 1'b0;
      flagged_beam  <= '0;
      next_start    <= '0;
      passed_sent   <= 1'b0;
      commit_passed <= 1'b0;
      commit_seen   <= 1'b0;
      epoch_owed[0] <= '0;
      epoch_owed[1] <= '0;
      holding_old   <= '0;
      for (int c = 0; c < NUM_BEAMS; c++) begin
        emit[c]         <= '0;
        jump[c]         <= 1'b0;
        jump_end[c]     <= '0;
        jump_epoch[c]   <= 1'b0;
        emit_parity[c]  <= 1'b0;
        marker_valid[c] <= 1'b0;
        marker_seq[c]   <= '0;
        spare_valid[c]  <= 1'b0;
        spare_seq[c]    <= '0;
        queued[c]       <= '0;
        noted[c]        <= '0;
      end
    end else begin
      passed_sent   <= commit_pending && (passed_sent || all_passed);
      commit_passed <= passed_now;
      commit_seen   <= commit_pending;

      // Blocks begun under the old bank
      holding_old   <= mid_block & (commit_rise ? at_commit_block : holding_old);

      // Epoch starts owed by a commit
      if (commit_rise && commit_new_epoch) begin
        epoch_owed[!current_bank] <= '1;
      end
      if ((data_go || flag_go) && bank_epoch[pick_beam]) begin
        epoch_owed[pick_bank][pick_beam] <= 1'b0;
      end

      if (flagged_taken) begin
        flagged_valid <= 1'b0;
      end

      // Token output
      if (token_valid && token_ready) begin
        token_valid <= 1'b0;
      end
      if (data_go || flag_go) begin
        token_valid           <= 1'b1;
        token.beam            <= pick_beam;
        token.seq             <= pick_seq;
        token.epoch_start     <= pick_epoch;
        token.bank            <= pick_bank;
        token.has_buffer      <= data_go;
        token.buffer          <= data_go ? queue_buffer : '0;
        token.present         <= data_go ? queue_present : '0;
        emit[pick_beam]       <= pick_seq + 1'b1;
        jump_epoch[pick_beam] <= 1'b0;
        if (marker_hit[pick_beam]) begin
          marker_valid[pick_beam] <= 1'b0;
        end
        if (spare_hit[pick_beam]) begin
          spare_valid[pick_beam] <= 1'b0;
        end
        if (flag_go || !data_complete) begin
          flagged_valid <= 1'b1;
          flagged_beam  <= pick_beam;
        end
      end

      // Queue occupancy per beam
      // The push arrives late from the walk, so it only selects between two
      // counts formed without it. An entry lost in both copies stays counted
      // until the repair takes off what is left of the counts noted at the loss.
      for (int c = 0; c < NUM_BEAMS; c++) begin
        logic [BUFFER_W:0] drained;
        logic              leaves;
        leaves = (data_go && queue_beam == beam_t'(c))
            || (queue_discard && !queue_tag_error && queue_tag_beam == beam_t'(c));
        drained = queued[c] - (BUFFER_W + 1)'(leaves) - (repair ? noted[c] : '0);
        queued[c] <= (queue_push && queue_push_beam == beam_t'(c)) ? drained + 1'b1 : drained;
        if (entry_lost) begin
          noted[c] <= queued[c];
        end else if (repair) begin
          noted[c] <= '0;
        end else if (noted_leave && leaves) begin
          noted[c] <= noted[c] - 1'b1;
        end
      end

      // End of an old epoch
      for (int c = 0; c < NUM_BEAMS; c++) begin
        if (jump[c] && emit[c] == jump_end[c]) begin
          jump[c]        <= 1'b0;
          emit[c]        <= next_start;
          jump_epoch[c]  <= 1'b1;
          emit_parity[c] <= !emit_parity[c];
        end
      end

      // Rejoin mark; a rejoin starts only while a mark is free
      if (rejoin_fire) begin
        if (!marker_valid[rejoin_beam]) begin
          marker_valid[rejoin_beam] <= 1'b1;
          marker_seq[rejoin_beam]   <= rejoin_seq;
        end else begin
          spare_valid[rejoin_beam] <= 1'b1;
          spare_seq[rejoin_beam]   <= rejoin_seq;
        end
      end

      // Resynchronization
      if (resync_fire) begin
        next_start <= resync_start;
        for (int c = 0; c < NUM_BEAMS; c++) begin
          if (resync_first) begin
            emit[c]         <= resync_start;
            marker_valid[c] <= 1'b1;
            marker_seq[c]   <= resync_start;
            spare_valid[c]  <= 1'b0;
          end else begin
            jump[c]     <= 1'b1;
            jump_end[c] <= head_seq[c] + seq_t'(WINDOW);
            if (marker_valid[c] && sdiff(marker_seq[c], head_seq[c] + seq_t'(WINDOW)) >= 0) begin
              marker_valid[c] <= 1'b0;
            end
            if (spare_valid[c] && sdiff(spare_seq[c], head_seq[c] + seq_t'(WINDOW)) >= 0) begin
              spare_valid[c] <= 1'b0;
            end
          end
        end
      end
    end
  end

  // A rejoin mark made while the old epoch still leaves could match one of
  // its slots, so a beam in a jump starts no rejoin
  always_comb begin
    emit_jumping = 1'b0;
    for (int c = 0; c < NUM_BEAMS; c++) begin
      emit_jumping |= jump[c];
      rejoin_blocked[c] = jump[c] || (marker_valid[c] && spare_valid[c]);
    end
  end

endmodule
