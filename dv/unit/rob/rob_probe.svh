// =============================================================================
// rob_probe.svh : time-base probes after beam outages
// =============================================================================

// Probes run without the reference model. Each checks its own counter
// deltas and beam status, and the checks below hold for every probe.

typedef struct {
  slot_token_t token;
  longint      cycle;
} probe_token_t;

typedef struct {
  int     code;
  int     beam;
  seq_t   info;
  longint cycle;
} probe_event_t;

localparam int LOG_RESYNC = 3;
localparam int LOG_REJOIN = 5;

bit           probe_mode = 0;
int           probe_errors = 0;
probe_token_t probe_tokens     [   NUM_BEAMS] [        $];
probe_event_t probe_events     [           $];
seq_t         probe_starts     [   NUM_BEAMS] [        $];
bit           probe_held       [POOL_BUFFERS];
int           probe_baseline   [NUM_COUNTERS] [NUM_BEAMS];

// -----------------------------------------------------------------------------
// Record
// -----------------------------------------------------------------------------
always @(posedge clk) begin
  if (!reset && probe_mode) begin
    if (slot.valid && slot.ready) begin
      probe_token_t entry;
      entry.token = slot.token;
      entry.cycle = cycle;
      probe_tokens[slot.token.beam].push_back(entry);
      if (slot.token.has_buffer) begin
        if (probe_held[slot.token.buffer])
          probe_fail($sformatf(
                     "buffer %0d handed out again (beam %0d seq %0d) before its return",
                     slot.token.buffer,
                     slot.token.beam,
                     slot.token.seq
                     ));
        probe_held[slot.token.buffer] = 1;
      end
    end
    if (slot.free_valid) probe_held[slot.free_buffer] = 0;
    if (log.valid && log.ready) begin
      probe_event_t event_record;
      event_record.code  = int'(log.event_entry.code);
      event_record.beam  = int'(log.event_entry.beam);
      event_record.info  = log.event_entry.info;
      event_record.cycle = cycle;
      probe_events.push_back(event_record);
    end
  end
end

function automatic void probe_fail(string message);
  $display("PROBE FAIL: %s (cycle %0d)", message, cycle);
  probe_errors++;
endfunction

// -----------------------------------------------------------------------------
// Stimulus helpers
// -----------------------------------------------------------------------------
task automatic probe_restart(int quorum, int timeout, int jump = 100);
  reset = 1;
  repeat (3) @(negedge clk);
  cfg.resync_beams = 4'(quorum);
  cfg.beam_timeout = 32'(timeout);
  cfg.max_jump     = 16'(jump);
  model            = new(cfg.max_jump, cfg.beam_timeout, cfg.resync_beams);
  consumer_stall   = 0;
  reading.delete();
  pending_reads.delete();
  foreach (actual_counts[i, j]) actual_counts[i][j] = 0;
  foreach (probe_tokens[b]) probe_tokens[b].delete();
  foreach (probe_starts[b]) probe_starts[b].delete();
  foreach (probe_held[f]) probe_held[f] = 0;
  probe_events.delete();
  reset = 0;
  idle(POOL_BUFFERS * WORDS + 16);
endtask

// Every beam sends first to first + 15, then every beam falls silent until lost
task automatic probe_outage(seq_t first);
  for (int i = 0; i < 16; i++) send_all(first + i);
  while (beam_lost != '1) idle(1);
  idle(4 * NUM_BEAMS);
  probe_snapshot();
endtask

function automatic void probe_snapshot();
  foreach (actual_counts[c, b]) probe_baseline[c][b] = actual_counts[c][b];
endfunction

function automatic int probe_delta(counter_e id, int beam);
  return actual_counts[id][beam] - probe_baseline[id][beam];
endfunction

// A negative value leaves its beam unchecked
function automatic void probe_expect(string phase, counter_e id, int values[NUM_BEAMS]);
  for (int b = 0; b < NUM_BEAMS; b++) begin
    if (values[b] >= 0 && probe_delta(id, b) != values[b])
      probe_fail($sformatf(
                 "%s: %s of beam %0d is %0d, expected %0d",
                 phase,
                 id.name(),
                 b,
                 probe_delta(
                     id, b
                 ),
                 values[b]
                 ));
  end
endfunction

task automatic probe_status(string phase, logic [NUM_BEAMS-1:0] lost, logic [NUM_BEAMS-1:0] ahead);
  idle(4);
  if (beam_lost !== lost || beam_ahead !== ahead)
    probe_fail($sformatf(
               "%s: beam_lost %b beam_ahead %b, expected %b and %b",
               phase,
               beam_lost,
               beam_ahead,
               lost,
               ahead
               ));
endtask

function automatic int probe_count_events(int code, int beam = -1);
  int n = 0;
  foreach (probe_events[i])
  if (probe_events[i].code == code && (beam < 0 || probe_events[i].beam == beam)) n++;
  return n;
endfunction

// The newest STREAM_RESYNC must start at start
task automatic probe_expect_resync(string phase, seq_t start);
  idle(8);
  for (int i = probe_events.size() - 1; i >= 0; i--) begin
    if (probe_events[i].code == LOG_RESYNC) begin
      if (probe_events[i].info != start)
        probe_fail($sformatf(
                   "%s: resynchronized at %0d, expected %0d", phase, probe_events[i].info, start));
      return;
    end
  end
  probe_fail($sformatf("%s: no resynchronization logged, expected one at %0d", phase, start));
endtask

// A block-boundary slot that must carry epoch_start without a BEAM_REJOIN entry
function automatic void probe_allow_start(int beam, seq_t seq);
  probe_starts[beam].push_back(seq);
endfunction

// -----------------------------------------------------------------------------
// End of a phase
// -----------------------------------------------------------------------------
// A resynchronization far away moves every window out, then a stalled consumer
// and 20 packets per beam show that the pool holds all of its buffers.
task automatic probe_flush(string phase, seq_t far);
  int resyncs;
  int written;
  int overruns;
  consumer_stall = 0;
  drain();

  resyncs = probe_count_events(LOG_RESYNC);
  for (int b = 0; b < NUM_BEAMS; b++) send(b, 0, far);
  drain();
  if (probe_count_events(LOG_RESYNC) != resyncs + 1)
    probe_fail($sformatf(
               "%s: flush at %0d gave %0d resynchronizations",
               phase,
               far,
               probe_count_events(
                   LOG_RESYNC
               ) - resyncs
               ));
  else probe_expect_resync({phase, ", flush"}, far);

  probe_snapshot();
  consumer_stall = 1;
  for (int i = 1; i <= 20; i++) send_all(far + i);
  written  = 0;
  overruns = 0;
  for (int b = 0; b < NUM_BEAMS; b++) begin
    written += probe_delta(WRITTEN, b);
    overruns += probe_delta(OVERRUN, b);
  end
  if (written != POOL_BUFFERS || overruns != 20 * NUM_BEAMS - POOL_BUFFERS)
    probe_fail($sformatf(
               "%s: stalled pool took %0d packets and overran %0d, expected %0d and %0d",
               phase,
               written,
               overruns,
               POOL_BUFFERS,
               20 * NUM_BEAMS - POOL_BUFFERS
               ));
  consumer_stall = 0;
  drain();
endtask

// Cycle in which beam b starts the epoch of the first resynchronization after
// the given cycle
function automatic longint probe_epoch_end(int b, longint after);
  foreach (probe_events[r]) begin
    if (probe_events[r].code != LOG_RESYNC || probe_events[r].cycle <= after) continue;
    foreach (probe_tokens[b][i])
    if (probe_tokens[b][i].cycle > probe_events[r].cycle && probe_tokens[b][i].token.epoch_start
          && probe_tokens[b][i].token.seq == probe_events[r].info)
      return probe_tokens[b][i].cycle;
    return probe_events[r].cycle;
  end
  return 64'h7FFF_FFFF_FFFF_FFFF;
endfunction

// Token order, epoch starts and counters over the whole phase
task automatic probe_check(string phase);
  bit used[int];

  for (int b = 0; b < NUM_BEAMS; b++) begin
    int   present = 0;
    int   flagged = 0;
    seq_t previous;

    // Order inside each epoch
    foreach (probe_tokens[b][i]) begin
      slot_token_t t;
      t = probe_tokens[b][i].token;
      if (i == 0 && !t.epoch_start)
        probe_fail($sformatf(
                   "%s: first token of beam %0d (seq %0d) starts no epoch", phase, b, t.seq));
      if (i > 0 && !t.epoch_start && t.seq != previous + 1)
        probe_fail(
            $sformatf(
            "%s: beam %0d sent seq %0d after %0d without epoch_start", phase, b, t.seq, previous));
      previous = t.seq;
      for (int k = 0; k < CHANNEL_BLOCKS; k++) present += int'(t.present[k]);
      if (t.present != '1) flagged++;
    end
    if (present != actual_counts[WRITTEN][b] || flagged != actual_counts[SLOT_FLAGGED][b])
      probe_fail($sformatf(
                 "%s: beam %0d tokens carry %0d blocks and %0d flagged slots, counters %0d and %0d",
                 phase,
                 b,
                 present,
                 flagged,
                 actual_counts[WRITTEN][b],
                 actual_counts[SLOT_FLAGGED][b]
                 ));

    // Every epoch start has a cause, each cause is used once per beam
    foreach (probe_tokens[b][i]) begin
      probe_token_t entry;
      bit           found;
      int           match;
      entry = probe_tokens[b][i];
      if (!entry.token.epoch_start) continue;
      found = 0;
      match = -1;
      foreach (probe_starts[b][k])
      if (match < 0 && probe_starts[b][k] == entry.token.seq) match = k;
      if (match >= 0) begin
        found = 1;
        probe_starts[b].delete(match);
      end
      foreach (probe_events[e]) begin
        if (found || used.exists(e * NUM_BEAMS + b) || probe_events[e].cycle >= entry.cycle)
          continue;
        if (probe_events[e].info != entry.token.seq) continue;
        if (probe_events[e].code == LOG_RESYNC
            || (probe_events[e].code == LOG_REJOIN && probe_events[e].beam == b
                && entry.cycle < probe_epoch_end(
                b, probe_events[e].cycle
            ))) begin
          found = 1;
          used[e*NUM_BEAMS+b] = 1;
        end
      end
      if (!found)
        probe_fail($sformatf(
                   "%s: beam %0d seq %0d carries epoch_start with no resynchronization or rejoin there",
                   phase,
                   b,
                   entry.token.seq
                   ));
    end
    foreach (probe_starts[b][k])
    probe_fail($sformatf(
               "%s: beam %0d seq %0d sent without its epoch_start", phase, b, probe_starts[b][k]));
  end

  // Every resynchronization starts every beam at N
  foreach (probe_events[e]) begin
    if (probe_events[e].code != LOG_RESYNC) continue;
    for (int b = 0; b < NUM_BEAMS; b++) begin
      bit found = 0;
      foreach (probe_tokens[b][i])
      if (probe_tokens[b][i].cycle > probe_events[e].cycle && probe_tokens[b][i].token.epoch_start
            && probe_tokens[b][i].token.seq == probe_events[e].info)
        found = 1;
      if (!found)
        probe_fail($sformatf(
                   "%s: beam %0d never started the epoch at %0d", phase, b, probe_events[e].info));
    end
  end

  // Slot R of every rejoin carries epoch_start, unless a resynchronization
  // ended the epoch before R
  foreach (probe_events[e]) begin
    int     b;
    seq_t   rejoin;
    longint resync_cycle = -1;
    seq_t   resync_start;
    bit     settled = 0;
    if (probe_events[e].code != LOG_REJOIN) continue;
    b      = probe_events[e].beam;
    rejoin = probe_events[e].info;
    foreach (probe_events[r]) begin
      if (resync_cycle < 0 && probe_events[r].code == LOG_RESYNC
          && probe_events[r].cycle > probe_events[e].cycle) begin
        resync_cycle = probe_events[r].cycle;
        resync_start = probe_events[r].info;
      end
    end
    foreach (probe_tokens[b][i]) begin
      slot_token_t t;
      if (settled || probe_tokens[b][i].cycle <= probe_events[e].cycle) continue;
      t = probe_tokens[b][i].token;
      if (resync_cycle >= 0 && probe_tokens[b][i].cycle > resync_cycle && t.epoch_start
          && t.seq == resync_start) begin
        settled = 1;
        if (i > 0 && sdiff(probe_tokens[b][i-1].token.seq, rejoin) >= 0)
          probe_fail($sformatf(
                     "%s: beam %0d passed rejoin slot %0d without it before the new epoch",
                     phase,
                     b,
                     rejoin
                     ));
      end else if (t.seq == rejoin) begin
        settled = 1;
        if (!t.epoch_start)
          probe_fail($sformatf(
                     "%s: rejoin slot %0d of beam %0d sent without epoch_start", phase, rejoin, b));
      end
    end
    if (!settled)
      probe_fail($sformatf("%s: rejoin slot %0d of beam %0d never sent", phase, rejoin, b));
  end

  if (reading.size() != 0) probe_fail($sformatf("%s: consumer still holds buffers", phase));
  for (int b = 0; b < NUM_BEAMS; b++) begin
    if (actual_counts[LOG_DROPPED][b] != 0) probe_fail($sformatf("%s: log events dropped", phase));
  end
  for (int b = 0; b < NUM_BEAMS; b++) begin
    int starts = 0;
    foreach (probe_tokens[b][i]) starts += int'(probe_tokens[b][i].token.epoch_start);
    $display("%s: beam %0d sent %0d tokens, %0d epoch starts", phase, b, probe_tokens[b].size(),
             starts);
  end
  $display("%s: checked, %0d probe failures so far", phase, probe_errors);
endtask

task automatic probe_close(string phase, seq_t far);
  probe_flush(phase, far);
  probe_check(phase);
  probe_print(phase);
endtask

function automatic void probe_print(string phase);
  $display("%s: counters", phase);
  for (int c = 0; c < NUM_COUNTERS - 1; c++) begin
    counter_e id;
    string    line;
    id   = counter_e'(c);
    line = "";
    for (int b = 0; b < NUM_BEAMS; b++) line = {line, $sformatf(" %6d", actual_counts[c][b])};
    $display("  %-14s%s", id.name(), line);
  end
endfunction

// -----------------------------------------------------------------------------
// Slipped beam first
// -----------------------------------------------------------------------------
// After an outage of every beam, beam 2 comes back first, 50 ahead of the
// others, sets T and starts its rejoin at first + 96. Beams 0 and 1 behind
// their heads are outside and resynchronize back to first + 64. Beam 2 is
// AHEAD from then on, also once it is lost again.
task automatic probe_slip_ahead();
  int   quorums[5] = '{2, 3, 4, 2, 2};
  seq_t firsts [5] = '{32'd4352, 32'd4352, 32'd4352, 32'hFFFF_FFC0, 32'd4352};
  bit   stalled[5] = '{0, 0, 0, 0, 1};
  foreach (quorums[p]) begin
    string phase;
    seq_t  first;
    first = firsts[p];
    phase = $sformatf("slip_ahead Q %0d first %0d", quorums[p], first);
    if (stalled[p]) phase = {phase, " stalled"};
    probe_restart(quorums[p], 5000);
    consumer_stall = stalled[p];
    probe_outage(first);

    for (int i = 43; i < 103; i++) begin
      if (i == 50) consumer_stall = 0;
      send(2, 0, first + i + 50);
      send(0, 0, first + i);
      send(1, 0, first + i);
      if (i == 43) begin
        probe_expect({phase, ", beam 1 back"}, STREAM_RESYNC, '{0, 1, 0, 0});
        probe_expect_resync({phase, ", beam 1 back"}, first + 64);
        probe_status({phase, ", beam 1 back"}, 4'b0000, 4'b0000);
      end
      send(3, 0, first + i);
    end

    probe_expect(phase, OUTSIDE, '{1, 1, 0, 0});
    probe_expect(phase, STREAM_RESYNC, '{0, 1, 0, 0});
    probe_expect(phase, REJOIN_DROP, '{0, 0, 1, 0});
    probe_expect(phase, AHEAD, '{0, 0, 59, 0});
    probe_expect(phase, LATE, '{20, 20, 0, 21});
    probe_expect(phase, WRITTEN, '{39, 39, 0, 39});
    probe_expect(phase, BEAM_LOST, '{0, 0, 1, 0});
    probe_status(phase, 4'b0100, 4'b0100);
    probe_close(phase, first + 32'h4000_0000);
  end
endtask

// With tokens stalled from before the outage, the first epoch start is still
// unsent when beam 2 takes the second mark for its rejoin.

// Beam 0's outside record outlasts a step of T by the returning beam 2, and
// records exactly max_jump apart agree while those one further apart do not
task automatic probe_slip_records();
  string phase;
  seq_t  first;
  first = 32'd4608;
  phase = "slip_records";
  probe_restart(2, 5000);
  probe_outage(first);

  send(2, 0, first + 93);
  send(0, 0, first + 43);
  send(1, 0, first - 58);
  send(2, 0, first + 94);
  probe_expect({phase, ", no agreement"}, OUTSIDE, '{1, 1, 0, 0});
  probe_expect({phase, ", no agreement"}, STREAM_RESYNC, '{0, 0, 0, 0});
  probe_expect({phase, ", no agreement"}, REJOIN_DROP, '{0, 0, 2, 0});
  probe_status({phase, ", no agreement"}, 4'b1111, 4'b0000);

  send(3, 0, first - 57);
  probe_expect({phase, ", agreement"}, OUTSIDE, '{1, 1, 0, 1});
  probe_expect({phase, ", agreement"}, STREAM_RESYNC, '{0, 0, 0, 1});
  probe_expect_resync({phase, ", agreement"}, first + 64);
  probe_status({phase, ", agreement"}, 4'b0000, 4'b0000);

  for (int i = 44; i < 76; i++)
    for (int b = 0; b < NUM_BEAMS; b++) if (b != 2) send(b, 0, first + i);
  probe_expect(phase, LATE, '{20, 20, 0, 20});
  probe_expect(phase, WRITTEN, '{12, 12, 0, 12});
  probe_close(phase, first + 32'h4000_0000);
endtask

// Beam 2 comes back first 50 ahead and falls silent. Once it is no longer
// returning every beam counts, so beam 0 alone resynchronizes back to
// first + 64, and beam 2's rejoin slot first + 96 is dropped with its epoch.
// Beam 2 is lost again and rejoins at that same slot.
task automatic probe_slip_silent();
  string phase;
  seq_t  first;
  seq_t  next;
  first = 32'd4864;
  phase = "slip_silent";
  probe_restart(2, 5000);
  probe_outage(first);

  send(2, 0, first + 93);
  idle(5000 + 8 * NUM_BEAMS);
  send(0, 0, first + 43);
  probe_expect({phase, ", beam 0 back"}, STREAM_RESYNC, '{1, 0, 0, 0});
  probe_expect_resync({phase, ", beam 0 back"}, first + 64);
  probe_status({phase, ", beam 0 back"}, 4'b0000, 4'b0000);

  send(1, 0, first + 43);
  send(3, 0, first + 43);
  for (int i = 44; i < 76; i++)
    for (int b = 0; b < NUM_BEAMS; b++) if (b != 2) send(b, 0, first + i);
  probe_expect(phase, OUTSIDE, '{1, 0, 0, 0});
  probe_expect(phase, REJOIN_DROP, '{0, 0, 1, 0});
  probe_expect(phase, LATE, '{20, 21, 0, 21});
  probe_expect(phase, WRITTEN, '{12, 12, 0, 12});

  // Beam 2, lost again, rejoins at its dropped rejoin slot first + 96
  next = first + 76;
  while (!beam_lost[2] && sdiff(
      next, first + 90
  ) < 0) begin
    for (int b = 0; b < NUM_BEAMS; b++) if (b != 2) send(b, 0, next);
    next++;
  end
  if (!beam_lost[2]) probe_fail({phase, ": beam 2 not lost again"});
  while (sdiff(
      next, first + 101
  ) < 0) begin
    send_all(next);
    next++;
  end
  if (probe_count_events(LOG_REJOIN, 2) != 2)
    probe_fail($sformatf("%s: beam 2 rejoined %0d times", phase, probe_count_events(LOG_REJOIN, 2)
               ));
  probe_expect(phase, WRITTEN, '{37, 37, 5, 37});
  probe_status(phase, 4'b0000, 4'b0000);
  probe_close(phase, first + 32'h4000_0000);
endtask

// Beam 2 comes back first and falls silent, beam 1 comes back 7 ahead of it
// and pushes beam 2's head to first + 85, so its rejoin slot first + 96 lies
// inside its window. Beams 0 and 3 behind their heads resynchronize back to
// first + 64. Beam 2's old epoch ends at first + 100 and still carries the
// epoch start at first + 96, while beam 1's rejoin slot first + 128 is dropped.
task automatic probe_slip_window();
  string phase;
  seq_t  first;
  first = 32'd6144;
  phase = "slip_window";
  probe_restart(2, 5000);
  probe_outage(first);

  send(2, 0, first + 93);
  idle(5000 + 8 * NUM_BEAMS);
  send(1, 0, first + 100);
  send(0, 0, first + 43);
  probe_expect({phase, ", beam 0 back"}, STREAM_RESYNC, '{0, 0, 0, 0});
  send(3, 0, first + 43);
  probe_expect({phase, ", beam 3 back"}, OUTSIDE, '{1, 0, 0, 1});
  probe_expect({phase, ", beam 3 back"}, REJOIN_DROP, '{0, 1, 1, 0});
  probe_expect({phase, ", beam 3 back"}, STREAM_RESYNC, '{0, 0, 0, 1});
  probe_expect_resync({phase, ", beam 3 back"}, first + 64);
  drain();
  foreach (probe_tokens[2][i]) begin
    if (probe_tokens[2][i].token.seq == first + 96 && !probe_tokens[2][i].token.epoch_start)
      probe_fail({phase, ": beam 2 sent its rejoin slot without epoch_start"});
  end

  for (int i = 44; i < 76; i++)
    for (int b = 0; b < NUM_BEAMS; b++) if (b != 2) send(b, 0, first + i);
  probe_expect(phase, LATE, '{20, 20, 0, 20});
  probe_expect(phase, WRITTEN, '{12, 12, 0, 12});
  probe_close(phase, first + 32'h4000_0000);
endtask

// Beam 2 comes back first, and its return ends while a packet of beam 0 behind
// its head is in flight. Beam 0 was looked up while beam 2 was returning, so
// it needs a second beam behind its head and leaves the stream alone. Beam 1,
// looked up after the end, resynchronizes alone.
task automatic probe_return_ends();
  string  phase;
  seq_t   first;
  longint accepted;
  first = 32'd6656;
  phase = "return_ends";
  probe_restart(2, 5000);
  probe_outage(first);

  send(2, 0, first + 93);
  accepted = cycle - (GAP + 1);
  idle(int'(accepted + 5000 - 20 - cycle) - 2);
  send(0, 0, first + 43);
  probe_expect({phase, ", beam 0"}, OUTSIDE, '{1, 0, 0, 0});
  probe_expect({phase, ", beam 0"}, STREAM_RESYNC, '{0, 0, 0, 0});
  probe_status({phase, ", beam 0"}, 4'b1111, 4'b0000);

  send(1, 0, first + 43);
  probe_expect({phase, ", beam 1"}, STREAM_RESYNC, '{0, 1, 0, 0});
  probe_expect_resync({phase, ", beam 1"}, first + 64);
  probe_close(phase, first + 32'h4000_0000);
endtask

// Beams 3 and 0 come back first, beams 2 and 1 come back 30 behind them. Beam
// 2 is looked up with one carrying beam and is outside. Beam 1 is looked up
// with two, which ends the provisional rules, so it is LATE and the records of
// beams 2 and 1 never agree.
task automatic probe_carrying_quorum();
  string phase;
  seq_t  first;
  first = 32'd6912;
  phase = "carrying_quorum";
  probe_restart(2, 5000);
  probe_outage(first);

  send(3, 0, first + 43);
  send(2, 0, first + 13);
  send(0, 0, first + 44);
  send(1, 0, first + 14);
  probe_expect({phase, ", beam 1 back"}, OUTSIDE, '{0, 0, 1, 0});
  probe_expect({phase, ", beam 1 back"}, LATE, '{0, 1, 0, 0});
  probe_expect({phase, ", beam 1 back"}, STREAM_RESYNC, '{0, 0, 0, 0});

  for (int i = 45; i <= 100; i++) begin
    send(3, 0, first + i);
    send(0, 0, first + i);
    send(2, 0, first + i - 30);
    send(1, 0, first + i - 30);
  end
  probe_expect(phase, REJOIN_DROP, '{20, 0, 0, 20});
  probe_expect(phase, WRITTEN, '{37, 0, 0, 37});
  probe_expect(phase, LATE, '{0, 57, 56, 0});
  probe_expect(phase, OUTSIDE, '{0, 0, 1, 0});
  probe_expect(phase, STREAM_RESYNC, '{0, 0, 0, 0});
  probe_status(phase, 4'b0110, 4'b0000);
  probe_close(phase, first + 32'h4000_0000);

  // A bad frame looked up with two carrying beams leaves the provisional rules
  // in force, so once both returns have ended beam 1 behind its head is
  // outside and resynchronizes alone
  phase = "carrying_quorum, bad frame";
  probe_restart(2, 5000);
  probe_outage(first);
  send(3, 0, first + 43);
  send(0, 0, first + 44);
  send(1, 0, first + 45, 0);
  idle(5000 + 8 * NUM_BEAMS);
  send(1, 0, first + 20);
  probe_expect(phase, ABORTED, '{0, 1, 0, 0});
  probe_expect(phase, OUTSIDE, '{0, 1, 0, 0});
  probe_expect(phase, STREAM_RESYNC, '{0, 1, 0, 0});
  probe_expect_resync(phase, first + 32);
  probe_close(phase, first + 32'h4000_0000);
endtask

// max_jump edges: after an outage a first packet max_jump past T moves it and
// one further resynchronizes alone, and at max_jump 32,767 a packet that far
// behind or ahead is LATE or AHEAD while one further is outside
task automatic probe_edges();
  string phase;
  seq_t  first;
  seq_t  start;
  first = 32'd6400;

  phase = "edges, max_jump past T";
  probe_restart(2, 5000);
  probe_outage(first);
  send(2, 0, first + 115);
  send(0, 0, first + 43);
  send(1, 0, first + 43);
  probe_expect(phase, OUTSIDE, '{1, 1, 0, 0});
  probe_expect(phase, REJOIN_DROP, '{0, 0, 1, 0});
  probe_expect(phase, STREAM_RESYNC, '{0, 1, 0, 0});
  probe_expect_resync(phase, first + 64);
  probe_close(phase, first + 32'h4000_0000);

  phase = "edges, max_jump + 1 past T";
  probe_restart(2, 5000);
  probe_outage(first);
  send(2, 0, first + 116);
  probe_expect(phase, OUTSIDE, '{0, 0, 1, 0});
  probe_expect(phase, STREAM_RESYNC, '{0, 0, 1, 0});
  probe_expect_resync(phase, first + 128);
  probe_status(phase, 4'b0000, 4'b0000);
  probe_close(phase, first + 32'h4000_0000);

  phase = "edges, max_jump 32767";
  first = 32'd131072;
  probe_restart(2, 5000, 32767);
  for (int i = 0; i < 16; i++) send_all(first + i);
  probe_snapshot();
  send(0, 0, first + 15 - 32767);
  send(1, 0, first + 15 - 32767);
  probe_expect(phase, LATE, '{1, 1, 0, 0});
  send(0, 0, first + 15 - 32768);
  send(1, 0, first + 15 - 32768);
  start = block_ceiling(first + 15 - 32768);
  probe_expect(phase, OUTSIDE, '{1, 1, 0, 0});
  probe_expect(phase, STREAM_RESYNC, '{0, 1, 0, 0});
  probe_expect_resync(phase, start);
  send(2, 0, start - 1 + 32767);
  send(3, 0, start - 1 + 32768);
  probe_expect(phase, AHEAD, '{0, 0, 1, 0});
  probe_expect(phase, OUTSIDE, '{1, 1, 0, 1});
  probe_expect(phase, STREAM_RESYNC, '{0, 1, 0, 0});
  probe_status(phase, 4'b0000, 4'b0100);
  probe_close(phase, first + 32'h4000_0000);
endtask

// -----------------------------------------------------------------------------
// A slipped beam that is live first
// -----------------------------------------------------------------------------
// Beam 2 comes back first 53 ahead at a block boundary and is live at once, or
// 50 ahead and live at its rejoin slot after four packets. The time base stays
// provisional, so beams 0 and 1 behind their heads still resynchronize back
// to first + 64, and beam 2 is AHEAD from then on.
task automatic probe_slip_live();
  string names  [2] = '{"at a boundary", "past R"};
  int    slipped[2] = '{53, 50};
  int    solo   [2] = '{0, 4};
  seq_t  first;
  first = 32'd5120;
  foreach (names[p]) begin
    string phase;
    int    back;
    phase = $sformatf("slip_live %s", names[p]);
    back  = 43 + solo[p];
    probe_restart(2, 5000);
    probe_outage(first);

    for (int i = 43; i < back; i++) send(2, 0, first + i + slipped[p]);
    for (int i = back; i < 143; i++) begin
      send(2, 0, first + i + slipped[p]);
      for (int b = 0; b < NUM_BEAMS; b++) if (b != 2) send(b, 0, first + i);
      if (i == back) probe_expect_resync({phase, ", beams 0 and 1 back"}, first + 64);
    end

    probe_expect(phase, OUTSIDE, '{1, 1, 0, 0});
    probe_expect(phase, STREAM_RESYNC, '{0, 1, 0, 0});
    probe_expect(phase, REJOIN_DROP, '{0, 0, solo[p] == 0 ? 0 : 3, 0});
    probe_expect(phase, LATE, '{63 - back, 63 - back, 0, 64 - back});
    probe_expect(phase, AHEAD, '{0, 0, 142 - back, 0});
    probe_expect(phase, WRITTEN, '{79, 79, solo[p] == 0 ? 1 : 2, 79});
    probe_expect(phase, BEAM_LOST, '{0, 0, 1, 0});
    probe_status(phase, 4'b0100, 4'b0100);
    probe_close(phase, first + 32'h4000_0000);
  end
endtask

// -----------------------------------------------------------------------------
// A slipped beam that owns the stream
// -----------------------------------------------------------------------------
// Beam 2 comes back first and slipped, and the three other beams agree with
// each other. In the last 50 spectra they must be written with beam 2 dropped.
task automatic probe_slip_owner_phase(string phase, int slipped, int honest);
  int   recovered;
  seq_t first;
  first = 32'd5120;
  probe_restart(2, 5000);
  probe_outage(first);

  for (int i = 43; i < 143; i++) begin
    send(2, 0, first + i + slipped);
    for (int b = 0; b < NUM_BEAMS; b++) if (b != 2) send(b, 0, first + i + honest);
    if (i == 93) probe_snapshot();
  end

  recovered = 0;
  for (int b = 0; b < NUM_BEAMS; b++) if (b != 2 && probe_delta(WRITTEN, b) >= 40) recovered++;
  if (recovered != NUM_BEAMS - 1)
    probe_fail($sformatf(
               "%s: in the last 50 spectra beams 0, 1, 3 wrote %0d, %0d, %0d and beam 2 %0d",
               phase,
               probe_delta(
                   WRITTEN, 0
               ),
               probe_delta(
                   WRITTEN, 1
               ),
               probe_delta(
                   WRITTEN, 3
               ),
               probe_delta(
                   WRITTEN, 2
               )
               ));
  probe_print(phase);
  probe_close(phase, first + 32'h4000_0000);
endtask

// Beam 2 holds T 50 behind the others, which are outside and resynchronize
task automatic probe_slip_owner();
  probe_slip_owner_phase("slip_owner behind", 0, 50);
endtask

// Beam 2 comes back 75 ahead, past max_jump of the old time base, and its
// first packet resynchronizes the stream alone at first + 128. The others are
// LATE up to that block boundary, which takes most of the last 50 spectra.
task automatic probe_slip_past_jump();
  probe_slip_owner_phase("slip_past_jump", 75, 0);
endtask

// -----------------------------------------------------------------------------
// Honest beams back in turn
// -----------------------------------------------------------------------------
// After an outage every beam comes back on the common timeline, one after
// another in a different order for each quorum. Each is written from its
// rejoin slot on, and nothing else changes.
task automatic probe_staggered();
  int   starts[4][NUM_BEAMS] = '{'{20, 10, 30, 0}, '{0, 40, 5, 12}, '{24, 8, 0, 31}, '{3, 2, 1, 0}};
  seq_t first;
  first = 32'd5376;
  for (int quorum = 1; quorum <= NUM_BEAMS; quorum++) begin
    string phase;
    int    drops  [NUM_BEAMS];
    int    written[NUM_BEAMS];
    int    zero   [NUM_BEAMS] = '{default: 0};
    phase = $sformatf("staggered Q %0d", quorum);
    probe_restart(quorum, 5000);
    probe_outage(first);

    for (int r = 0; r < 80; r++) begin
      for (int b = 0; b < NUM_BEAMS; b++) if (r >= starts[quorum-1][b]) send(b, 0, first + 40 + r);
    end

    for (int b = 0; b < NUM_BEAMS; b++) begin
      seq_t back;
      seq_t rejoin;
      back       = first + 40 + starts[quorum-1][b];
      rejoin     = block_ceiling(back);
      drops[b]   = sdiff(rejoin, back);
      written[b] = sdiff(first + 120, rejoin);
      if (back == rejoin) probe_allow_start(b, rejoin);
    end
    probe_expect(phase, REJOIN_DROP, drops);
    probe_expect(phase, WRITTEN, written);
    probe_expect(phase, LATE, zero);
    probe_expect(phase, AHEAD, zero);
    probe_expect(phase, OUTSIDE, zero);
    probe_expect(phase, STREAM_RESYNC, zero);
    probe_expect(phase, BEAM_LOST, zero);
    probe_status(phase, 4'b0000, 4'b0000);
    probe_close(phase, first + 32'h4000_0000);
  end
endtask

// -----------------------------------------------------------------------------
// Epoch starts while tokens are stalled
// -----------------------------------------------------------------------------
// Beams 0 to 2 send one spectrum each until the BEAM_LOST count of beam 3
// reaches lost
task automatic probe_until_lost(inout seq_t next, input int lost);
  while (actual_counts[BEAM_LOST][3] < lost) begin
    for (int b = 0; b < 3; b++) send(b, 0, next);
    next++;
  end
  for (int b = 0; b < 3; b++) send(b, 0, next);
  next++;
endtask

// With tokens stalled, beam 3 is lost and rejoins twice, silent each time
// before R, and its third return, at a block boundary, finds both marks in
// use, so it stays lost.
// Once tokens flow again it rejoins, and every R carries epoch_start.
task automatic probe_stalled_marks();
  string phase;
  seq_t  first;
  seq_t  next;
  seq_t  rejoins[3];
  first = 32'd5632;
  phase = "stalled_marks";
  probe_restart(2, 5000);
  for (int i = 0; i < 16; i++) send_all(first + i);
  drain();
  probe_snapshot();
  consumer_stall = 1;
  next = first + 16;

  for (int k = 0; k < 2; k++) begin
    probe_until_lost(next, k + 1);
    if (next % 32 == 0) for (int b = 0; b < 3; b++) send(b, 0, next++);
    rejoins[k] = block_ceiling(next);
    send(3, 0, next);
    if (probe_count_events(LOG_REJOIN, 3) != k + 1)
      probe_fail($sformatf("%s: return %0d of beam 3 logged no rejoin", phase, k + 1));
  end

  probe_until_lost(next, 3);
  while (next % 32 != 0) begin
    for (int b = 0; b < 3; b++) send(b, 0, next);
    next++;
  end
  send(3, 0, next);
  send(3, 0, next + 1);
  probe_expect({phase, ", no mark"}, WRITTEN, '{-1, -1, -1, 0});
  probe_expect({phase, ", no mark"}, REJOIN_DROP, '{0, 0, 0, 4});
  probe_expect({phase, ", no mark"}, BEAM_LOST, '{0, 0, 0, 3});
  if (probe_count_events(LOG_REJOIN, 3) != 2)
    probe_fail($sformatf("%s: beam 3 rejoined with both marks in use", phase));
  probe_status({phase, ", no mark"}, 4'b1000, 4'b0000);

  consumer_stall = 0;
  drain();
  if (next % 32 == 0) for (int b = 0; b < 3; b++) send(b, 0, next++);
  rejoins[2] = block_ceiling(next);
  send(3, 0, next);
  if (probe_count_events(LOG_REJOIN, 3) != 3)
    probe_fail($sformatf("%s: beam 3 did not rejoin once tokens flowed", phase));
  while (sdiff(
      next, rejoins[2] + 8
  ) < 0) begin
    send_all(next);
    next++;
  end
  probe_status(phase, 4'b0000, 4'b0000);

  foreach (rejoins[k]) begin
    int n = 0;
    foreach (probe_events[e])
    if (probe_events[e].code == LOG_REJOIN && probe_events[e].info == rejoins[k]) n++;
    if (n != 1) probe_fail($sformatf("%s: rejoin at %0d logged %0d times", phase, rejoins[k], n));
  end
  probe_close(phase, first + 32'h4000_0000);
endtask

// With data held in every window and tokens stalled, the stream jumps back by
// 500. The old epoch is still being sent, so beam 3 cannot rejoin and a jump
// forward does not resynchronize. Once tokens flow, both happen.
task automatic probe_stalled_resync();
  string phase;
  seq_t  first;
  seq_t  next;
  seq_t  rejoin;
  first = 32'd5888;
  phase = "stalled_resync";
  probe_restart(2, 5000);
  for (int i = 0; i < 31; i++) send_all(first + i);
  send_all(first + 33);
  send_all(first + 35);
  drain();
  consumer_stall = 1;

  send(0, 0, first - 500);
  send(1, 0, first - 500);
  probe_expect_resync({phase, ", back"}, block_ceiling(first - 500));
  probe_snapshot();
  next = block_ceiling(first - 500);
  probe_until_lost(next, 1);

  send(3, 0, next);
  send(0, 0, next + 1000);
  send(1, 0, next + 1000);
  probe_expect({phase, ", old epoch unsent"}, REJOIN_DROP, '{0, 0, 0, 1});
  probe_expect({phase, ", old epoch unsent"}, STREAM_RESYNC, '{0, 0, 0, 0});
  probe_expect({phase, ", old epoch unsent"}, OUTSIDE, '{1, 1, 0, 0});
  if (probe_count_events(LOG_REJOIN, 3) != 0)
    probe_fail($sformatf("%s: beam 3 rejoined while the old epoch was unsent", phase));
  probe_status({phase, ", old epoch unsent"}, 4'b1000, 4'b0000);

  consumer_stall = 0;
  drain();
  if (next % 32 == 0) for (int b = 0; b < 3; b++) send(b, 0, next++);
  rejoin = block_ceiling(next);
  send(3, 0, next);
  while (sdiff(
      next, rejoin + 4
  ) < 0) begin
    send_all(next);
    next++;
  end
  send(0, 0, next + 1000);
  send(1, 0, next + 1000);
  probe_expect({phase, ", forward"}, STREAM_RESYNC, '{0, 1, 0, 0});
  probe_expect_resync({phase, ", forward"}, block_ceiling(next + 1000));
  if (probe_count_events(LOG_REJOIN, 3) != 1)
    probe_fail($sformatf("%s: beam 3 did not rejoin once tokens flowed", phase));
  probe_close(phase, first + 32'h4000_0000);
endtask

// -----------------------------------------------------------------------------
// Outside records under the provisional rules
// -----------------------------------------------------------------------------
// After an outage of every beam, beam 2 comes back first 53 ahead at a block
// boundary and is live at once. Beam 0's outside record behind its head
// outlasts the next step of T by beam 2, so beam 1 behind its head makes the
// second vote and resynchronizes back to first + 64. With a timeout of 1,000
// cycles the LATE packets of the rest of that block keep beams 0, 1 and 3
// alive, and only the silent beam 2 is lost.
task automatic probe_clear_group();
  string phase;
  seq_t  first;
  first = 32'd7424;
  phase = "clear_records, group kept";
  probe_restart(2, 1000);
  probe_outage(first);

  send(2, 0, first + 96);
  send(0, 0, first + 43);
  send(2, 0, first + 97);
  probe_expect({phase, ", first vote"}, OUTSIDE, '{1, 0, 0, 0});
  probe_expect({phase, ", first vote"}, WRITTEN, '{0, 0, 2, 0});
  probe_expect({phase, ", first vote"}, STREAM_RESYNC, '{0, 0, 0, 0});
  probe_status({phase, ", first vote"}, 4'b1011, 4'b0000);

  send(1, 0, first + 44);
  probe_expect({phase, ", second vote"}, OUTSIDE, '{1, 1, 0, 0});
  probe_expect({phase, ", second vote"}, STREAM_RESYNC, '{0, 1, 0, 0});
  probe_expect_resync({phase, ", second vote"}, first + 64);
  probe_status({phase, ", second vote"}, 4'b0000, 4'b0000);

  for (int i = 45; i < 76; i++)
    for (int b = 0; b < NUM_BEAMS; b++) if (b != 2) send(b, 0, first + i);
  probe_expect(phase, LATE, '{19, 19, 0, 19});
  probe_expect(phase, WRITTEN, '{12, 12, 2, 12});
  probe_expect(phase, BEAM_LOST, '{0, 0, 1, 0});
  probe_status(phase, 4'b0100, 4'b0000);
  probe_close(phase, first + 32'h4000_0000);
endtask

// At quorum 3, beams 2 and 3 come back first at a block boundary and are live
// at once, so two beams carry T and the rules stay provisional. Beam 2's
// record past max_jump is cleared when beam 3 moves T, so beam 3's own record
// beside it finds no partner. A second record of beam 2 with no step between
// them then resynchronizes the stream.
task automatic probe_clear_counting();
  string phase;
  seq_t  first;
  first = 32'd7424;
  phase = "clear_records, counting cleared";
  probe_restart(3, 5000);
  probe_outage(first);

  send(2, 0, first + 96);
  send(3, 0, first + 96);
  send(2, 0, first + 600);
  send(2, 0, first + 97);
  send(3, 0, first + 97);
  send(3, 0, first + 601);
  probe_expect({phase, ", after the step"}, OUTSIDE, '{0, 0, 1, 1});
  probe_expect({phase, ", after the step"}, WRITTEN, '{0, 0, 2, 2});
  probe_expect({phase, ", after the step"}, STREAM_RESYNC, '{0, 0, 0, 0});
  probe_status({phase, ", after the step"}, 4'b0011, 4'b0000);

  send(2, 0, first + 602);
  probe_expect(phase, OUTSIDE, '{0, 0, 2, 1});
  probe_expect(phase, STREAM_RESYNC, '{0, 0, 1, 0});
  probe_expect_resync(phase, first + 608);
  probe_status(phase, 4'b0000, 4'b0000);
  probe_close(phase, first + 32'h4000_0000);
endtask

// Beam 2 comes back first at a block boundary and is live at once, and beam 3
// comes back inside the block and is returning. Two beams carry T at quorum 2,
// so beam 0 behind its head is LATE and leaves no record.
task automatic probe_clear_carried();
  string phase;
  seq_t  first;
  first = 32'd7424;
  phase = "clear_records, returning beam carries";
  probe_restart(2, 5000);
  probe_outage(first);

  send(2, 0, first + 96);
  send(3, 0, first + 90);
  send(0, 0, first + 43);
  probe_expect(phase, LATE, '{1, 0, 0, 0});
  probe_expect(phase, OUTSIDE, '{0, 0, 0, 0});
  probe_expect(phase, REJOIN_DROP, '{0, 0, 0, 1});
  probe_expect(phase, WRITTEN, '{0, 0, 1, 0});
  probe_status(phase, 4'b1011, 4'b0000);
  probe_close(phase, first + 32'h4000_0000);
endtask

task automatic probe_clear_records();
  probe_clear_group();
  probe_clear_counting();
  probe_clear_carried();
endtask

// -----------------------------------------------------------------------------
// Dispatch
// -----------------------------------------------------------------------------
task automatic run_probe(string name);
  case (name)
    "probe_slip_ahead":      probe_slip_ahead();
    "probe_slip_records":    probe_slip_records();
    "probe_slip_silent":     probe_slip_silent();
    "probe_slip_window":     probe_slip_window();
    "probe_edges":           probe_edges();
    "probe_carrying_quorum": probe_carrying_quorum();
    "probe_return_ends":     probe_return_ends();
    "probe_slip_live":       probe_slip_live();
    "probe_slip_owner":      probe_slip_owner();
    "probe_slip_past_jump":  probe_slip_past_jump();
    "probe_staggered":       probe_staggered();
    "probe_stalled_marks":   probe_stalled_marks();
    "probe_stalled_resync":  probe_stalled_resync();
    "probe_clear_records":   probe_clear_records();
    default:                 fail({"unknown probe ", name});
  endcase
  if (probe_errors != 0) fail($sformatf("%0d probe failures", probe_errors));
endtask
