// =============================================================================
// rob_scenarios.svh : directed scenarios of the reorder testbench
// =============================================================================

// Sync the stream at a block boundary: two beams complete the quorum
task automatic start_stream(seq_t first);
  send_all(first);
endtask

// In-order traffic with swaps inside the window and duplicates
task automatic scenario_basic(seq_t first, int spectra);
  start_stream(first);
  for (int i = 1; i < spectra; i += 2) begin
    for (int b = 0; b < NUM_BEAMS; b++) begin
      if ($urandom_range(3) == 0) begin
        send_spectrum(b, first + i + 1);
        send_spectrum(b, first + i);
      end else begin
        send_spectrum(b, first + i);
        send_spectrum(b, first + i + 1);
      end
      if ($urandom_range(7) == 0) send(b, 0, first + i);
    end
  end
endtask

// One lost packet, then the spectra 16 and 32 later arrive intact
task automatic scenario_dr1(seq_t first);
  ready_percent = 30;
  start_stream(first);
  stream(first + 1, 99);
  for (int b = 0; b < NUM_BEAMS; b++) begin
    for (int k = 0; k < CHANNEL_BLOCKS; k++) if (!(b == 0 && k == 0)) send(b, k, first + 100);
  end
  stream(first + 101, 40);
  ready_percent = 100;
endtask

// Loss bursts on one beam and on every beam
task automatic scenario_burst(seq_t first);
  seq_t s;
  s = first;
  start_stream(s);
  stream(s + 1, 30);
  s += 31;
  for (int i = 0; i < 3; i++) begin
    int length;
    length = (i == 0) ? 17 : (i == 1) ? 64 : 65;
    // One beam misses the burst
    stream(s, length, 1);
    s += length;
    stream(s, 20);
    s += 20;
    // Every beam misses it; it starts 10 spectra before a block boundary
    s = ((s + 31) & ~seq_t'(31)) - 10;
    s += length;
    stream(s, 40);
    s += 40;
  end
endtask

// A beam falls silent past its timeout and returns
task automatic scenario_silent(seq_t first);
  seq_t s;
  int   silent;
  s = first;
  start_stream(s);
  stream(s + 1, 20);
  s += 21;
  silent = 2 * int'(cfg.beam_timeout) / ((NUM_BEAMS - 1) * CHANNEL_BLOCKS * (PACKET_WORDS + 2 + GAP)) + 8;
  stream(s, silent, 3);
  s += silent;
  stream(s, 60);
endtask

// Every beam jumps within and beyond max_jump
task automatic scenario_jump(seq_t first);
  seq_t s;
  s = first;
  start_stream(s);
  stream(s + 1, 20);
  s += 21 + 90;
  stream(s, 30);
  s += 30 + 500;
  stream(s, 50);
endtask

// Sequence wrap inside a burst
task automatic scenario_wrap();
  seq_t s;
  s = 32'hFFFF_FFC0;
  start_stream(s);
  stream(s + 1, 40);
  s += 41;
  stream(s, 30, 0);
  s += 30;
  stream(s, 10);
  s += 10 + 70;
  stream(s, 40);
endtask

// Pool exhausted by a stalled consumer
task automatic scenario_overrun(seq_t first);
  start_stream(first);
  stream(first + 1, 20);
  consumer_stall = 1;
  stream(first + 21, POOL_BUFFERS / NUM_BEAMS + 24);
  consumer_stall = 0;
  idle(20000);
  stream(first + 45 + POOL_BUFFERS / NUM_BEAMS, 40);
endtask

// One beam runs ahead of the others by 64
task automatic scenario_hijack(seq_t first);
  start_stream(first);
  stream(first + 1, 20);
  for (int i = 21; i < 180; i++) begin
    for (int b = 0; b < NUM_BEAMS; b++) send_spectrum(b, first + i + ((b == 2) ? 64 : 0));
  end
endtask

// Link outage with a dead beam, then a beamformer restart at sequence 0
task automatic scenario_outage(seq_t first);
  start_stream(first);
  stream(first + 1, 30);
  idle(3 * int'(cfg.beam_timeout));
  stream(first + 5000, 40, 3);
  stream(first + 5040, 20);
  stream(0, 60);
endtask

// Model counterexamples
task automatic scenario_model(seq_t first);
  // A resynchronization before any slot of the first epoch has left
  send_all(first);
  send(0, 0, first + 4000);
  send(1, 0, first + 4000);
  stream(first + 4001, 30);

  // A bad frame leaves partial words in a shared buffer, then the block is written
  send(0, 0, first + 4031);
  send(0, CHANNEL_BLOCKS - 1, first + 4031, 1, 10, 1);
  send(0, CHANNEL_BLOCKS - 1, first + 4031, 0, PACKET_WORDS, 1);
  send(0, CHANNEL_BLOCKS - 1, first + 4031);
  for (int k = 1; k < CHANNEL_BLOCKS - 1; k++) send(0, k, first + 4031);
  for (int b = 1; b < NUM_BEAMS; b++) send_spectrum(b, first + 4031);

  // A slide past slots that still hold buffers, then the next block of the same spectrum
  send(0, 0, first + 4033);
  send(0, 0, first + 4035);
  for (int b = 1; b < NUM_BEAMS; b++) send_spectrum(b, first + 4032);
  send(1, 0, first + 4070);
  send(0, 0, first + 4070);
  for (int k = 1; k < CHANNEL_BLOCKS; k++) send(0, k, first + 4070);
  stream(first + 4071, 30);
endtask

// Commit of a bank at a block
task automatic scenario_commit(seq_t first);
  int pulses = 0;
  start_stream(first);
  stream(first + 1, 10);
  commit_block     = block_t'((first + 64) >> 5);
  commit_new_epoch = 1;
  commit_pending   = 1;
  model.commit(commit_block);
  fork
    begin
      stream(first + 11, 100);
    end
    begin
      while (pulses == 0) begin
        @(posedge clk);
        if (commit_passed) pulses++;
      end
      @(negedge clk);
      current_bank   = 1;
      commit_pending = 0;
    end
  join
  if (pulses != 1) fail("commit_passed pulses");
endtask

// Commit with a new epoch at a block that every beam has passed. Beams 0 and
// 1 have sent the whole block and beams 2 and 3 part of it. Beams 2 and 3 keep
// the old bank to the end of that block, so the commit passes only once they
// have sent the next block's first slot, and every beam starts the epoch there.
task automatic scenario_commit_passed(seq_t first);
  int pulses = 0;
  start_stream(first);
  stream(first + 1, 40);
  for (int i = 41; i < 64; i++) begin
    send_spectrum(0, first + i);
    send_spectrum(1, first + i);
  end
  drain();
  commit_block     = block_t'((first + 32) >> 5);
  commit_new_epoch = 1;
  commit_pending   = 1;
  model.commit(commit_block);
  repeat (200) begin
    @(posedge clk);
    if (commit_passed) pulses++;
  end
  if (pulses != 0) fail("commit passed inside a block begun under the old bank");
  fork
    begin
      stream(first + 64, 40);
    end
    begin
      while (pulses == 0) begin
        @(posedge clk);
        if (commit_passed) pulses++;
      end
      @(negedge clk);
      current_bank   = 1;
      commit_pending = 0;
      repeat (200) begin
        @(posedge clk);
        if (commit_passed) pulses++;
      end
    end
  join
  if (pulses != 1) fail("commit_passed pulses");
endtask

// Reset in the middle of a packet, then a packet in the first cycle after it
task automatic scenario_reset(seq_t first);
  start_stream(first);
  stream(first + 1, 20);
  fork
    send(0, 0, first + 21);
    begin
      repeat (15) @(negedge clk);
      reset = 1;
    end
  join_any
  disable fork;
  pkt.start      = 0;
  pkt.word_valid = 0;
  pkt.done       = 0;
  pkt.good       = 0;
  repeat (3) @(negedge clk);
  model = new(cfg.max_jump, cfg.beam_timeout, cfg.resync_beams);
  reading.delete();
  pending_reads.delete();
  foreach (actual_counts[i, j]) actual_counts[i][j] = 0;
  reset = 0;
  start_stream(first + 1000);
  stream(first + 1001, 30);
endtask

// Reset with new settings, then the pool clear
task automatic restart(int quorum, int timeout);
  reset = 1;
  repeat (3) @(negedge clk);
  cfg.resync_beams = 4'(quorum);
  cfg.beam_timeout = 32'(timeout);
  model = new(cfg.max_jump, cfg.beam_timeout, cfg.resync_beams);
  reading.delete();
  pending_reads.delete();
  foreach (actual_counts[i, j]) actual_counts[i][j] = 0;
  tokens_seen = 0;
  data_tokens = 0;
  reset = 0;
  idle(POOL_BUFFERS * WORDS + 16);
endtask

// The design declares a loss, or the end of a return, up to NUM_BEAMS cycles
// after the limit and the model does not follow its turn, so no header lookup
// is sent while a live or rejoining beam is that close to its timeout
function automatic bit timeout_near();
  for (int b = 0; b < NUM_BEAMS; b++) begin
    longint silence;
    silence = cycle + 2 - model.last_accept[b];
    if (model.synced && model.mode[b] != LOST && silence >= longint'(cfg.beam_timeout) - 2
        && silence <= longint'(cfg.beam_timeout) + 4 * NUM_BEAMS)
      return 1;
  end
  return 0;
endfunction

// Beams 0 to live - 1 send spectra first to first + spectra - 1, one packet
// about every 150 cycles
task automatic paced(seq_t first, int spectra, int live);
  for (int i = 0; i < spectra; i++) begin
    for (int b = 0; b < live; b++) begin
      while (timeout_near()) idle(1);
      send_spectrum(b, first + i);
      idle(108);
    end
  end
endtask

// Every quorum from 2 up, with all but quorum - 1 beams silent past their
// timeout: the live beams go on, jump to a new epoch, and the others rejoin
task automatic scenario_quorum(seq_t first);
  for (int quorum = 2; quorum <= NUM_BEAMS; quorum++) begin
    restart(quorum, 3000);
    start_stream(first);
    stream(first + 1, 7);
    paced(first + 8, 48, quorum - 1);
    paced(first + 672, 40, quorum - 1);
    stream(first + 712, 40);
    if (quorum < NUM_BEAMS) check_all($sformatf("quorum %0d", quorum));
  end
endtask

// One packet of a beam, then the rest of about 150 cycles
task automatic paced_send(int beam, seq_t seq);
  while (timeout_near()) idle(1);
  send_spectrum(beam, seq);
  idle(108);
endtask

// Waits until the design has declared the beams lost, and until the model,
// which declares a loss a few cycles later, agrees
task automatic await_lost(logic [NUM_BEAMS-1:0] beams);
  while ((beam_lost & beams) != beams) idle(1);
  idle(4 * NUM_BEAMS);
endtask

task automatic expect_count(string phase, counter_e id, int beam, int value);
  if (actual_counts[id][beam] != value)
    fail($sformatf(
         "%s: counter %s beam %0d is %0d, expected %0d",
         phase,
         id.name(),
         beam,
         actual_counts[id][beam],
         value
         ));
endtask

// Every beam sends first to first + 7 and beam 0 goes on alone until the
// others are lost
task automatic lose_all_but_beam0(seq_t first);
  start_stream(first);
  paced(first + 1, 7, NUM_BEAMS);
  for (int i = 8; i < 16; i++) paced_send(0, first + i);
  await_lost({{(NUM_BEAMS - 1) {1'b1}}, 1'b0});
endtask

// A lost beam jumps J ahead of the only live beam: its packets are AHEAD and
// the live beam loses nothing
task automatic scenario_lost_ahead(seq_t first);
  int jumps[3] = '{24, 56, 100};
  cfg.max_jump = 16'd128;
  foreach (jumps[j]) begin
    string phase;
    phase = $sformatf("lost_ahead J %0d", jumps[j]);
    restart(2, 10_000);
    lose_all_but_beam0(first);
    for (int i = 16; i < 48; i++) begin
      paced_send(0, first + i);
      if (i < 20) paced_send(2, first + i + jumps[j]);
    end
    check_all(phase);
    expect_count(phase, LATE, 0, 0);
    expect_count(phase, WRITTEN, 0, 47);
    expect_count(phase, AHEAD, 2, 4);
  end
endtask

// Two or three beams run past the time base while the rest fall silent; once
// those are lost, the next packet moves T back within the window and is written
task automatic scenario_lost_quorum(seq_t first);
  for (int live = 2; live <= 3; live++) begin
    string phase;
    phase = $sformatf("lost_quorum %0d of quorum %0d", live, live + 1);
    restart(live + 1, 16_000);
    start_stream(first);
    paced(first + 1, 7, NUM_BEAMS);
    paced(first + 8, 19, live);
    for (int b = 0; b < live; b++) expect_count(phase, AHEAD, b, 3);
    await_lost(~((NUM_BEAMS)'((1 << live) - 1)));
    paced(first + 27, 20, live);
    check_all(phase);
    for (int b = 0; b < live; b++) begin
      expect_count(phase, AHEAD, b, 3);
      expect_count(phase, WRITTEN, b, 43);
    end
  end
endtask

// Outside packets of lost beams do not resynchronize while beam 0 is live,
// and those of one beam do once every beam is lost
task automatic scenario_lost_outside(seq_t first);
  seq_t restart_seq;
  restart(2, 10_000);
  lose_all_but_beam0(first);
  for (int i = 16; i < 40; i++) begin
    paced_send(0, first + i);
    if (i < 20) begin
      paced_send(2, first + i + 500);
      paced_send(3, first + i + 500);
    end
  end
  check_all("lost_outside, beam 0 live");
  expect_count("lost_outside", STREAM_RESYNC, 2, 0);
  expect_count("lost_outside", STREAM_RESYNC, 3, 0);
  expect_count("lost_outside", OUTSIDE, 2, 4);
  expect_count("lost_outside", WRITTEN, 0, 39);

  await_lost('1);
  restart_seq = first + 1000;
  send_spectrum(2, restart_seq);
  stream(block_ceiling(restart_seq), 20);
  expect_count("lost_outside", STREAM_RESYNC, 2, 1);
endtask

// Beams from `live` up fall silent after first + 7 and are declared lost
// while the others send `spectra` more
task automatic lose_beams_from(int live, seq_t first, int spectra);
  start_stream(first);
  paced(first + 1, 7, NUM_BEAMS);
  paced(first + 8, spectra, live);
  await_lost(~((NUM_BEAMS)'((1 << live) - 1)));
endtask

task automatic expect_status(string phase, logic [NUM_BEAMS-1:0] lost, logic [NUM_BEAMS-1:0] ahead);
  idle(4);
  if (beam_lost !== lost || beam_ahead !== ahead)
    fail($sformatf(
         "%s: beam_lost %b beam_ahead %b, expected %b and %b",
         phase,
         beam_lost,
         beam_ahead,
         lost,
         ahead
         ));
endtask

// Beams 2 and 3 are lost. Beams 0 and 1 are 200 apart outside, and the lost
// beam 2 lies within max_jump of both, which must not bridge them because it
// does not count. Beam 0's next packet is 1 from beam 1's and resynchronizes.
task automatic scenario_lost_bridge(seq_t first);
  seq_t base;
  cfg.max_jump = 16'd128;
  restart(2, 3000);
  lose_beams_from(2, first, 11);
  base = model.time_base;
  if (base != first + 18) fail($sformatf("lost_bridge: time base %0d after the setup", base));

  send(0, 0, base + 1000);
  send(1, 0, base + 1200);
  send(2, 0, base + 1100);
  send(1, 0, base + 1201);
  idle(20);
  expect_count("lost_bridge, beam 2 outside", OUTSIDE, 2, 1);
  expect_count("lost_bridge, beam 2 outside", OUTSIDE, 1, 3);
  for (int b = 0; b < NUM_BEAMS; b++)
    expect_count("lost_bridge, no bridge", STREAM_RESYNC, b, (b == 1) ? 1 : 0);
  expect_status("lost_bridge, no bridge", 4'b1100, 4'b0000);

  send(0, 0, base + 1202);
  idle(20);
  expect_count("lost_bridge, resync", STREAM_RESYNC, 0, 1);
  expect_count("lost_bridge, resync", OUTSIDE, 0, 3);
  expect_status("lost_bridge, resync", 4'b0000, 4'b0000);
  stream(block_ceiling(base + 1202), 3);
  check_all("lost_bridge");
  for (int b = 0; b < NUM_BEAMS; b++) begin
    expect_count("lost_bridge", STREAM_RESYNC, b, (b < 2) ? 1 : 0);
    expect_count("lost_bridge", BEAM_LOST, b, (b < 2) ? 0 : 1);
  end
endtask

// Q = 2 with beam 3 lost. Beam 3's head is pushed to T - 15, so its flagged
// slots (T - s - 8 from s = first + 15) show every step of T.
task automatic scenario_window_step(seq_t first);
  seq_t s;
  restart(2, 3000);
  lose_beams_from(3, first, 8);
  s = first + 15;
  if (model.time_base != s)
    fail($sformatf("window_step: time base %0d after the setup", model.time_base));

  // Reaches s + 3, s + 9 and s + 14 take T to s + 9
  send_spectrum(0, s + 3);
  send_spectrum(1, s + 9);
  send_spectrum(2, s + 14);
  idle(100);
  expect_count("window_step, T s + 9", SLOT_FLAGGED, 3, 1);

  // Beam 2 at s + 14 is 17 behind the packet, so T stays
  send_spectrum(0, s + 31);
  idle(100);
  expect_count("window_step, beyond the window", AHEAD, 0, 1);
  expect_count("window_step, beyond the window", SLOT_FLAGGED, 3, 1);
  expect_status("window_step, beyond the window", 4'b1000, 4'b0001);

  // Beams 0 and 2 reach s + 14
  send_spectrum(0, s + 16);
  idle(100);
  expect_count("window_step, T s + 14", SLOT_FLAGGED, 3, 6);

  // 16 past T is written with a slide, 17 past T is AHEAD
  send_spectrum(0, s + 30);
  send_spectrum(0, s + 31);
  idle(100);
  expect_count("window_step, T s + 14", AHEAD, 0, 2);
  expect_count("window_step, T s + 14", WRITTEN, 0, 18);
  expect_count("window_step, T s + 14", SLOT_FLAGGED, 3, 6);
  expect_status("window_step, T s + 14", 4'b1000, 4'b0001);

  // Beam 1 joins beam 0 at s + 31, a step of 17
  send_spectrum(1, s + 31);
  idle(100);
  expect_count("window_step, T s + 31", SLOT_FLAGGED, 3, 23);
  expect_count("window_step, T s + 31", AHEAD, 1, 0);
  expect_status("window_step, T s + 31", 4'b1000, 4'b0000);
endtask

// Q = 2 with beam 3 lost, R = s + 17. Each packet of beam 3 up to R would
// move T if beam 3 counted, and beam_ahead of beam 0 shows that T stays.
task automatic scenario_rejoin_counts(seq_t first);
  seq_t s;
  restart(2, 3000);
  lose_beams_from(3, first, 8);
  s = first + 15;
  if (model.time_base != s)
    fail($sformatf("rejoin_counts: time base %0d after the setup", model.time_base));

  // Rejoin starts (case 4), and with beam 0 at s + 5 T stays at s
  send_spectrum(0, s + 5);
  send_spectrum(3, s + 5);
  send_spectrum(0, s + 21);
  idle(20);
  expect_count("rejoin_counts, rejoin start", REJOIN_DROP, 3, 1);
  expect_count("rejoin_counts, rejoin start", AHEAD, 0, 1);
  expect_status("rejoin_counts, rejoin start", 4'b1000, 4'b0001);

  // Beam 1 takes T to s + 4, and beam 3 before R (case 5) leaves it there
  send_spectrum(1, s + 4);
  send_spectrum(3, s + 12);
  idle(20);
  expect_count("rejoin_counts, before R", REJOIN_DROP, 3, 2);
  expect_status("rejoin_counts, before R", 4'b1000, 4'b0001);

  // The packet at R makes beam 3 live but was looked up while it was not
  send_spectrum(3, s + 17);
  idle(20);
  expect_count("rejoin_counts, at R", WRITTEN, 3, 9);
  expect_status("rejoin_counts, at R", 4'b0000, 4'b0001);

  // Beams 0 and 3 now take T to s + 17, so s + 22 is written
  send_spectrum(0, s + 22);
  idle(100);
  expect_count("rejoin_counts, live", AHEAD, 0, 1);
  expect_count("rejoin_counts, live", SLOT_FLAGGED, 2, 1);
  expect_status("rejoin_counts, live", 4'b0000, 4'b0000);
endtask

// Paced only by the timeout turn of the design
task automatic guarded_send(int beam, seq_t seq);
  while (timeout_near()) idle(1);
  send_spectrum(beam, seq);
endtask

// Every beam sends first to first + 15, then all fall silent until lost
task automatic outage_of_every_beam(int quorum, seq_t first, int timeout = 3000);
  restart(quorum, timeout);
  start_stream(first);
  stream(first + 1, 15);
  await_lost('1);
endtask

// Waits until the beam has had no accepted packet for its timeout and the
// design has checked it since
task automatic await_silence(int beam);
  while (cycle - model.last_accept[beam] <= longint'(cfg.beam_timeout) + 4 * NUM_BEAMS) idle(1);
endtask

task automatic expect_counts(string phase, counter_e id, int values[NUM_BEAMS]);
  for (int b = 0; b < NUM_BEAMS; b++) expect_count(phase, id, b, values[b]);
endtask

// After an outage of every beam, beams 0, 1 and 3 come back at first + 43
// (R = first + 64) and beam 2 comes back slipped ahead of them. Beam 2 does
// not return, so it never moves T. Its first packet is outside at quorum 3,
// where only two beams carry T at its lookup, and every other one is AHEAD.
task automatic scenario_outage_slip(seq_t first);
  int quorums[3] = '{2, 3, 3};
  int slips  [3] = '{50, 28, 56};
  foreach (slips[p]) begin
    string phase;
    phase = $sformatf("outage_slip Q %0d slip %0d", quorums[p], slips[p]);
    outage_of_every_beam(quorums[p], first);

    for (int i = 43; i < 84; i++) begin
      send_spectrum(0, first + i);
      send_spectrum(1, first + i);
      send_spectrum(2, first + i + slips[p]);
      send_spectrum(3, first + i);
    end

    check_all(phase);
    expect_counts(phase, LATE, '{0, 0, 0, 0});
    expect_counts(phase, OUTSIDE, '{1, 1, (quorums[p] == 2) ? 0 : 2, 0});
    expect_counts(phase, AHEAD, '{0, 0, (quorums[p] == 2) ? 41 : 40, 0});
    expect_counts(phase, REJOIN_DROP, '{21, 21, 0, 21});
    expect_counts(phase, WRITTEN, '{35, 35, (quorums[p] == 2) ? 16 : 15, 36});
    expect_status(phase, 4'b0100, 4'b0100);
  end
endtask

// After an outage of every beam, beam 0 starts its rejoin (R = first + 64)
// and falls silent. Beam 1 comes back 40 ahead and is outside while beam 0
// is returning, because one stray beam cannot outvote one returning beam.
// Once beam 0 is not returning, every beam counts and beam 1 moves T.
task automatic scenario_returning_silent(seq_t first);
  string phase;
  phase = "returning_silent";
  outage_of_every_beam(2, first);

  // Beam 0 returns and falls silent
  for (int i = 36; i < 40; i++) send_spectrum(0, first + i);
  expect_count({phase, ", beam 0 back"}, REJOIN_DROP, 0, 4);

  // Beam 1 held off by beam 0
  for (int i = 76; i < 80; i++) paced_send(1, first + i);
  expect_counts({phase, ", beam 0 returning"}, OUTSIDE, '{1, 5, 0, 0});
  expect_counts({phase, ", beam 0 returning"}, STREAM_RESYNC, '{0, 1, 0, 0});
  expect_status({phase, ", beam 0 returning"}, 4'b1111, 4'b0000);

  // T passes R of beam 0, which is live with an old last packet and is lost
  // again at its next turn
  await_silence(0);
  paced_send(1, first + 80);
  expect_count({phase, ", beam 0 no longer returning"}, REJOIN_DROP, 1, 1);
  expect_count({phase, ", beam 0 no longer returning"}, BEAM_LOST, 0, 2);
  expect_status({phase, ", beam 0 no longer returning"}, 4'b1111, 4'b0000);

  // Beams 1 to 3 rejoin at first + 96
  send_spectrum(2, first + 80);
  send_spectrum(3, first + 80);
  stream(first + 81, 39, 0);

  check_all(phase);
  expect_counts(phase, OUTSIDE, '{1, 5, 0, 0});
  expect_counts(phase, LATE, '{0, 0, 0, 0});
  expect_counts(phase, AHEAD, '{0, 0, 0, 0});
  expect_counts(phase, REJOIN_DROP, '{4, 16, 16, 16});
  expect_counts(phase, WRITTEN, '{15, 39, 40, 40});
  expect_counts(phase, BEAM_LOST, '{2, 1, 1, 1});
  expect_status(phase, 4'b0001, 4'b0000);
endtask

// The first packet after an outage of every beam sets T, here from beam 2
// slipped 50 ahead. The time base is provisional, so beams 0 and 1, which
// come back behind beam 2's head, are outside and resynchronize the stream at
// the next block boundary. The other beams are then LATE and beam 2 AHEAD
// until they jump up to it. The same holds when beam 2 is live at once. Then
// one beam that comes back alone moves the stream on.
task automatic scenario_outage_first(seq_t first);
  string phase;
  phase = "outage_first, beam 2 first";
  outage_of_every_beam(2, first);

  for (int i = 43; i < 53; i++) begin
    send_spectrum(2, first + i + 50);
    for (int b = 0; b < NUM_BEAMS; b++) if (b != 2) send_spectrum(b, first + i);
  end
  stream(first + 103, 41);

  check_all(phase);
  expect_counts(phase, OUTSIDE, '{2, 2, 0, 0});
  expect_counts(phase, STREAM_RESYNC, '{0, 2, 0, 0});
  expect_counts(phase, LATE, '{9, 9, 0, 10});
  expect_counts(phase, AHEAD, '{0, 0, 9, 0});
  expect_counts(phase, REJOIN_DROP, '{0, 0, 1, 0});
  expect_counts(phase, WRITTEN, '{56, 56, 57, 57});
  expect_status(phase, 4'b0000, 4'b0000);

  // Beam 2 comes back 36 ahead at a block boundary and is live at once, and
  // the time base stays provisional until beams 0 and 1 move the stream
  phase = "outage_first, beam 2 live at once";
  outage_of_every_beam(2, first);

  for (int i = 0; i < 36; i++) begin
    guarded_send(2, first + 96 + i);
    for (int b = 0; b < NUM_BEAMS; b++) if (b != 2) guarded_send(b, first + 60 + i);
  end

  check_all(phase);
  expect_counts(phase, OUTSIDE, '{2, 2, 0, 0});
  expect_counts(phase, STREAM_RESYNC, '{0, 2, 0, 0});
  expect_counts(phase, LATE, '{3, 3, 0, 4});
  expect_counts(phase, AHEAD, '{0, 0, 35, 0});
  expect_counts(phase, WRITTEN, '{47, 47, 17, 48});
  expect_counts(phase, BEAM_LOST, '{1, 1, 2, 1});
  expect_status(phase, 4'b0100, 4'b0100);

  phase = "outage_first, beam 1 alone";
  outage_of_every_beam(2, first);

  for (int i = 43; i < 84; i++) send_spectrum(1, first + i);

  check_all(phase);
  expect_counts(phase, LATE, '{0, 0, 0, 0});
  expect_counts(phase, REJOIN_DROP, '{0, 21, 0, 0});
  expect_counts(phase, WRITTEN, '{15, 35, 16, 16});
  expect_status(phase, 4'b1101, 4'b0000);
endtask

// After an outage of every beam, beam 1 comes back first and sets T, slipped
// ahead of the others or behind them. The others resynchronize the stream
// from their outside packets and must keep at least their last 32 spectra.
// Every token and count follows the model in each phase, and the shortfalls
// are reported once all phases have run.
task automatic slipped_phase(string phase, int quorum, int slipped, int others, int spectra,
                             seq_t first, inout string shortfall);
  int written[NUM_BEAMS];
  outage_of_every_beam(quorum, first, 4000);

  for (int i = 0; i < spectra; i++) begin
    if (i == spectra - 32) foreach (written[b]) written[b] = actual_counts[WRITTEN][b];
    guarded_send(1, first + slipped + i);
    guarded_send(2, first + others + i);
    guarded_send(3, first + others + i);
    guarded_send(0, first + others + i);
  end

  check_all(phase);
  for (int b = 0; b < NUM_BEAMS; b++) begin
    if (b != 1 && actual_counts[WRITTEN][b] - written[b] != 32)
      shortfall = {
        shortfall,
        $sformatf(" (%s beam %0d: %0d written)", phase, b, actual_counts[WRITTEN][b] - written[b])
      };
  end
endtask

// Beam 1 first 35 ahead, then first 40 behind the others. Behind them it is
// LATE once they have resynchronized the stream at first + 96, and lost once
// its head has moved.
task automatic scenario_slipped_first(seq_t first);
  string shortfall;
  shortfall    = "";
  cfg.max_jump = 16'd128;
  for (int quorum = 2; quorum <= NUM_BEAMS; quorum++)
    slipped_phase($sformatf("slipped_first Q %0d", quorum), quorum, 68, 33, 64, first, shortfall);

  for (int quorum = 2; quorum <= 3; quorum++) begin
    string phase;
    phase = $sformatf("slipped_first behind Q %0d", quorum);
    slipped_phase(phase, quorum, 28, 68, 96, first, shortfall);
    expect_counts(phase, OUTSIDE, '{1, 1, (quorum == 2) ? 1 : 2, 1});
    expect_counts(phase, STREAM_RESYNC, '{0, (quorum == 2) ? 1 : 0, (quorum == 2) ? 0 : 1, 1});
    expect_counts(phase, AHEAD, '{0, 0, 0, 0});
    expect_counts(phase, LATE, '{28, 95, 27, 27});
    expect_counts(phase, REJOIN_DROP, '{0, 1, 0, 0});
    expect_counts(phase, WRITTEN, '{83, 15, (quorum == 2) ? 84 : 83, 84});
    expect_counts(phase, BEAM_LOST, '{1, 2, 1, 1});
    expect_status(phase, 4'b0010, 4'b0000);
  end
  if (shortfall != "") fail({"slipped_first: last 32 spectra not all written", shortfall});
endtask

// Every beam sends n + 1 to n + 15 after a first resynchronization at n from
// outside packets, so slot n stays in the window with its epoch start. After
// an outage the beams come back in turn, and slot n + 32 of each, beam 1
// first, must carry epoch_start.
task automatic scenario_rejoin_mark(seq_t n);
  string phase;
  phase = "rejoin_mark";
  restart(2, 3000);
  send_spectrum(0, n - 5);
  send_spectrum(1, n - 5);
  stream(n + 1, 15);
  await_lost('1);

  for (int i = 20; i < 51; i++) begin
    guarded_send(1, n + i);
    guarded_send(2, n + i);
    guarded_send(3, n + i);
    guarded_send(0, n + i);
  end

  check_all(phase);
  expect_counts(phase, OUTSIDE, '{1, 1, 0, 0});
  expect_counts(phase, STREAM_RESYNC, '{0, 1, 0, 0});
  expect_counts(phase, REJOIN_DROP, '{12, 12, 12, 12});
  expect_counts(phase, WRITTEN, '{34, 34, 34, 34});
  expect_status(phase, 4'b0000, 4'b0000);
endtask

// Beams 0 and 1 resynchronize the stream at n from outside packets and send
// from n_sent to n + 15, and beams 2 and 3 stay silent until every beam is
// lost. Slot n of beam 0 is sent when n_sent is n.
task automatic outage_after_sync(seq_t n, seq_t n_sent);
  restart(2, 3000);
  send_spectrum(0, n - 5);
  send_spectrum(1, n - 5);
  for (seq_t s = n_sent; s != n + 16; s++) begin
    send_spectrum(0, s);
    send_spectrum(1, s);
  end
  await_lost('1);
endtask

// Beam 0 comes back at n + base, rejoins at the next block boundary, sends up
// to n + base + 20 and falls silent until lost again
task automatic rejoin_and_lose(seq_t n, int base);
  for (int i = base; i < base + 21; i++) guarded_send(0, n + i);
  await_lost(4'b0001);
endtask

// The token on offer while slot tokens are stalled
task automatic expect_offer(string phase, int beam, seq_t seq);
  if (!slot.valid || int'(slot.token.beam) != beam || slot.token.seq !== seq)
    fail($sformatf(
         "%s: offered token valid %b beam %0d seq %0d, expected beam %0d seq %0d",
         phase,
         slot.valid,
         slot.token.beam,
         slot.token.seq,
         beam,
         seq
         ));
endtask

// With slot tokens stalled, beam 0 rejoins until both of its marks are in use
// and its next packets start no rejoin: first after two rejoins, then with
// the start at n not yet offered and one rejoin. Once the tokens flow it
// rejoins again. A start that is offered but not taken has a free mark.
task automatic scenario_marks_busy(seq_t n);
  string phase;
  phase = "marks_busy, two rejoins";
  outage_after_sync(n, n);
  consumer_stall = 1;
  rejoin_and_lose(n, 20);
  rejoin_and_lose(n, 50);
  guarded_send(0, n + 80);
  guarded_send(0, n + 81);
  expect_count(phase, REJOIN_DROP, 0, 28);
  expect_status(phase, 4'b1111, 4'b0000);

  consumer_stall = 0;
  drain();
  for (int i = 100; i < 131; i++) guarded_send(0, n + i);

  check_all(phase);
  expect_counts(phase, OUTSIDE, '{1, 1, 0, 0});
  expect_counts(phase, STREAM_RESYNC, '{0, 1, 0, 0});
  expect_counts(phase, REJOIN_DROP, '{56, 0, 0, 0});
  expect_counts(phase, WRITTEN, '{35, 16, 0, 0});
  expect_counts(phase, BEAM_LOST, '{3, 1, 1, 1});
  expect_status(phase, 4'b1110, 4'b0000);

  // Slot n of beam 0 is the first to leave, so the start is offered and its
  // mark is free, and n + 50 rejoins at n + 64
  phase = "marks_busy, start offered";
  outage_after_sync(n, n + 1);
  consumer_stall = 1;
  rejoin_and_lose(n, 20);
  expect_offer(phase, 0, n);
  guarded_send(0, n + 50);
  guarded_send(0, n + 51);
  expect_count(phase, REJOIN_DROP, 0, 14);
  expect_status(phase, 4'b1111, 4'b0000);

  consumer_stall = 0;
  drain();
  for (int i = 70; i < 101; i++) guarded_send(0, n + i);

  check_all(phase);
  expect_counts(phase, OUTSIDE, '{1, 1, 0, 0});
  expect_counts(phase, STREAM_RESYNC, '{0, 1, 0, 0});
  expect_counts(phase, REJOIN_DROP, '{14, 0, 0, 0});
  expect_counts(phase, WRITTEN, '{55, 15, 0, 0});
  expect_counts(phase, BEAM_LOST, '{2, 1, 1, 1});
  expect_status(phase, 4'b1110, 4'b0000);

  // Beam 1 rejoins first, so slot n of beam 1 holds the token register and
  // the start of beam 0 waits behind it with its mark in use
  phase = "marks_busy, start waiting";
  outage_after_sync(n, n + 1);
  consumer_stall = 1;
  guarded_send(1, n + 20);
  expect_offer(phase, 1, n);
  rejoin_and_lose(n, 20);
  expect_offer(phase, 1, n);
  guarded_send(0, n + 50);
  guarded_send(0, n + 51);
  expect_count(phase, REJOIN_DROP, 0, 14);
  expect_status(phase, 4'b1111, 4'b0000);

  consumer_stall = 0;
  drain();
  for (int i = 70; i < 101; i++) guarded_send(0, n + i);

  check_all(phase);
  expect_counts(phase, OUTSIDE, '{1, 1, 0, 0});
  expect_counts(phase, STREAM_RESYNC, '{0, 1, 0, 0});
  expect_counts(phase, REJOIN_DROP, '{40, 1, 0, 0});
  expect_counts(phase, WRITTEN, '{29, 15, 0, 0});
  expect_counts(phase, BEAM_LOST, '{2, 2, 1, 1});
  expect_status(phase, 4'b1110, 4'b0000);
endtask

// Pool exhausted by a stalled consumer, so every buffer must be usable
task automatic exhaust_pool(seq_t first);
  consumer_stall = 1;
  stream(first, POOL_BUFFERS / NUM_BEAMS + 24);
  consumer_stall = 0;
  idle(6000);
  stream(first + 24 + POOL_BUFFERS / NUM_BEAMS, 20);
endtask

// Double-bit errors in queue entries, then in the queue copy alone; a pool
// that had lost a buffer at each would overrun early in the end
task automatic scenario_ecc(seq_t first);
  seq_t s;
  start_stream(first);
  stream(first + 1, 20);
  s = first + 21;
  for (int i = 0; i < 5; i++) begin
    consumer_stall = 1;
    stream(s, 8);
    idle(200);
    corrupt_queue(3 + i);
    consumer_stall = 0;
    idle(4000);
    s += 8;
  end

  consumer_stall = 1;
  stream(s, 12);
  idle(200);
  corrupt_queue_copy(4);
  consumer_stall = 0;
  idle(4000);
  s += 12;

  exhaust_pool(s);
endtask

// Both copies of one queue entry lost: its beam and buffer are unknown. The
// beam then goes silent, so no later entry of its own can carry it past the
// lost slot, and its slots leave at the repair. The pool must be whole after.
task automatic scenario_ecc_both(seq_t first);
  start_stream(first);
  stream(first + 1, 20);
  consumer_stall = 1;
  stream(first + 21, 12);
  idle(200);
  corrupt_queue(3, 1);
  consumer_stall = 0;
  idle(4000);
  stream(first + 33, 40, corrupted_beam);
  drain();
  model.queue_drained();
  exhaust_pool(first + 73);
endtask

// A return of a buffer that no consumer holds is ignored, counted and logged,
// and the pool stays whole
task automatic scenario_free_error(seq_t first);
  start_stream(first);
  stream(first + 1, 20);
  drain();
  stray_free = 5;
  idle(50);
  if (stray_free >= 0) fail("stray return not driven");
  model.counts[FREE_ERROR][0]++;
  if (logs_seen[4] != 1) fail($sformatf("%0d free-error log entries, expected 1", logs_seen[4]));
  exhaust_pool(first + 21);
endtask

task automatic run_scenario(string name);
  case (name)
    "basic":            scenario_basic(32'd1024, 200);
    "dr1":              scenario_dr1(32'd2048);
    "burst":            scenario_burst(32'd4096);
    "silent":           scenario_silent(32'd640);
    "jump":             scenario_jump(32'd960);
    "wrap":             scenario_wrap();
    "overrun":          scenario_overrun(32'd512);
    "hijack":           scenario_hijack(32'd320);
    "outage":           scenario_outage(32'd100_000_000);
    "model":            scenario_model(32'd256);
    "commit":           scenario_commit(32'd96);
    "commit_passed":    scenario_commit_passed(32'd96);
    "reset":            scenario_reset(32'd192);
    "ecc":              scenario_ecc(32'd1280);
    "ecc_both":         scenario_ecc_both(32'd1536);
    "free_error":       scenario_free_error(32'd1792);
    "quorum":           scenario_quorum(32'd2304);
    "lost_ahead":       scenario_lost_ahead(32'd2560);
    "lost_quorum":      scenario_lost_quorum(32'd2816);
    "lost_outside":     scenario_lost_outside(32'd3072);
    "lost_bridge":      scenario_lost_bridge(32'd3328);
    "window_step":      scenario_window_step(32'd3584);
    "rejoin_counts":    scenario_rejoin_counts(32'd3840);
    "outage_slip":      scenario_outage_slip(32'd4352);
    "returning_silent": scenario_returning_silent(32'd4608);
    "outage_first":     scenario_outage_first(32'd4864);
    "slipped_first":    scenario_slipped_first(32'd5120);
    "rejoin_mark":      scenario_rejoin_mark(32'd5408);
    "marks_busy":       scenario_marks_busy(32'd5664);
    "log_stall": begin
      log.ready = 0;
      scenario_outage(32'd100_000_000);
      drain();
      log.ready = 1;
      idle(100);
    end
    default:            fail({"unknown test ", name});
  endcase
endtask
