// =============================================================================
// tb_rob.sv : self-checking testbench of the reorder window
// =============================================================================

`timescale 1ns / 1ps

module tb_rob;
  import pmt_pkg::*;
  import rob_model_pkg::*;

  localparam int WORDS = NUM_CHANNELS / 8;
  localparam int GAP = 8;
  localparam int WATCHDOG = 20_000_000;

  logic                         clk = 1'b0;
  logic                         reset = 1'b1;
  cfg_reorder_t                 cfg;
  logic                         commit_pending = 1'b0;
  block_t                       commit_block = '0;
  logic                         commit_new_epoch = 1'b0;
  logic                         current_bank = 1'b0;
  logic                         commit_passed;
  logic         [NUM_BEAMS-1:0] beam_lost;
  logic         [NUM_BEAMS-1:0] beam_ahead;
  logic         [NUM_BEAMS-1:0] lost_seen = '0;
  logic         [NUM_BEAMS-1:0] ahead_seen = '0;

  pmt_pkt_if pkt ();
  pmt_slot_if slot ();
  pmt_count_if count ();
  pmt_log_if log ();
  pmt_scrub_if scrub ();

  pmt_rob dut (
      .clk             (clk),
      .reset           (reset),
      .cfg_reorder     (cfg),
      .commit_pending  (commit_pending),
      .commit_block    (commit_block),
      .commit_new_epoch(commit_new_epoch),
      .current_bank    (current_bank),
      .commit_passed   (commit_passed),
      .beam_lost       (beam_lost),
      .beam_ahead      (beam_ahead),
      .pkt             (pkt.sink),
      .slot            (slot.source),
      .count           (count.source),
      .log             (log.source),
      .scrub           (scrub.responder)
  );

  always #1.25 clk = !clk;

  rob_model model;
  string    test_name;
  longint   cycle = 0;
  int       errors = 0;
  int       actual_counts       [NUM_COUNTERS] [NUM_BEAMS];
  int       tokens_seen = 0;
  int       data_tokens = 0;
  int       logs_seen           [           8];
  bit       consumer_stall = 0;
  int       ready_percent = 100;

  always @(posedge clk) cycle <= cycle + 1;

  function automatic void fail(string message);
    $display("TEST FAILED: %s (cycle %0d)", message, cycle);
    errors++;
    $fatal(1, "%s", message);
  endfunction

  initial begin
    #(WATCHDOG * 2.5);
    fail("watchdog");
  end

  // ---------------------------------------------------------------------------
  // Packet driver
  // ---------------------------------------------------------------------------
  function automatic logic [63:0] pattern(int beam, int block, int word, seq_t seq);
    return {8'(beam), 8'(block), 8'(word), 8'hC3, seq};
  endfunction

  initial begin
    pkt.start         = 0;
    pkt.beam          = '0;
    pkt.channel_block = '0;
    pkt.seq           = '0;
    pkt.word_valid    = 0;
    pkt.word          = '0;
    pkt.done          = 0;
    pkt.good          = 0;
  end

  task automatic send(int beam, int block, seq_t seq, bit good = 1, int words = PACKET_WORDS,
                      bit corrupt = 0);
    @(negedge clk);
    pkt.start         = 1;
    pkt.beam          = beam_t'(beam);
    pkt.channel_block = channel_block_t'(block);
    pkt.seq           = seq;
    model.header(beam, block, seq, cycle);
    @(negedge clk);
    pkt.start = 0;
    for (int w = 0; w < words; w++) begin
      pkt.word_valid = 1;
      pkt.word       = corrupt ? 64'hDEAD_BEEF_0BAD_F00D : pattern(beam, block, w, seq);
      @(negedge clk);
    end
    pkt.word_valid = 0;
    pkt.done       = 1;
    pkt.good       = good;
    if (slot.valid) model.offer(int'(slot.token.beam), slot.token.seq, cycle);
    model.packet(beam, block, seq, good && words == PACKET_WORDS, cycle);
    @(negedge clk);
    pkt.done = 0;
    pkt.good = 0;
    repeat (GAP) @(negedge clk);
  endtask

  task automatic send_spectrum(int beam, seq_t seq);
    for (int k = 0; k < CHANNEL_BLOCKS; k++) send(beam, k, seq);
  endtask

  task automatic send_all(seq_t seq, int skip_beam = -1);
    for (int b = 0; b < NUM_BEAMS; b++) if (b != skip_beam) send_spectrum(b, seq);
  endtask

  task automatic stream(seq_t first, int spectra, int skip_beam = -1);
    for (int i = 0; i < spectra; i++) send_all(first + i, skip_beam);
  endtask

  task automatic idle(int cycles);
    repeat (cycles) @(negedge clk);
  endtask

  // ---------------------------------------------------------------------------
  // Consumer: takes tokens, reads present blocks, returns buffers
  // ---------------------------------------------------------------------------
  typedef struct {
    slot_token_t token;
    int          next_word;
    int          responses;
    int          total;
  } reading_t;

  reading_t reading         [$];
  int       pending_reads   [$];
  int       stray_free = -1;

  initial begin
    slot.ready       = 0;
    slot.read_valid  = 0;
    slot.read_buffer = '0;
    slot.read_word   = '0;
    slot.free_valid  = 0;
    slot.free_buffer = '0;
  end

  function automatic int present_count(logic [CHANNEL_BLOCKS-1:0] present);
    int n = 0;
    for (int k = 0; k < CHANNEL_BLOCKS; k++) n += present[k];
    return n;
  endfunction

  function automatic void check_token(slot_token_t t);
    expect_t e;
    int b = int'(t.beam);
    if (model.expected[b].size() == 0) begin
      fail($sformatf("unexpected token beam %0d seq %0d", b, t.seq));
      return;
    end
    e = model.expected[b].pop_front();
    if (t.seq !== e.seq || t.epoch_start !== e.epoch || t.present !== e.present
        || t.has_buffer !== (e.present != 0)) begin
      fail($sformatf(
           "token beam %0d: got seq %0d epoch %0d present %b buffer %0d, expected seq %0d epoch %0d present %b",
           b,
           t.seq,
           t.epoch_start,
           t.present,
           t.has_buffer,
           e.seq,
           e.epoch,
           e.present
           ));
    end
    if (t.bank !== ((commit_pending && sdiff(
            t.seq, model.bank_switch_seq[t.beam]
        ) >= 0) ? !current_bank : current_bank))
      fail("token bank");
  endfunction

  always @(posedge clk) begin
    if (!reset) begin
      // Token handshake
      if (slot.valid && slot.ready) begin
        tokens_seen++;
        if (!probe_mode) check_token(slot.token);
        if (slot.token.has_buffer) begin
          reading_t r;
          r.token     = slot.token;
          r.next_word = 0;
          r.responses = 0;
          r.total     = present_count(slot.token.present) * PACKET_WORDS;
          reading.push_back(r);
          data_tokens++;
        end
      end

      // Read responses, two cycles after the request
      if (slot.read_data_valid) begin
        int index;
        index = pending_reads.pop_front();
        begin
          int k, w, blk;
          slot_token_t t;
          t = reading[0].token;
          k = 0;
          for (blk = 0; blk < CHANNEL_BLOCKS; blk++) begin
            if (t.present[blk]) begin
              if (k == index / PACKET_WORDS) break;
              k++;
            end
          end
          w = index % PACKET_WORDS;
          if (slot.read_data !== pattern(t.beam, blk, w, t.seq) || slot.read_error)
            fail($sformatf(
                 "pool data beam %0d seq %0d block %0d word %0d: %h",
                 t.beam,
                 t.seq,
                 blk,
                 w,
                 slot.read_data
                 ));
          reading[0].responses++;
        end
      end
    end
  end

  // The model needs the first cycle of every offer, ready or not
  always @(negedge clk) begin
    if (!reset && slot.valid) model.offer(int'(slot.token.beam), slot.token.seq, cycle);
  end

  // Drive reads and returns on the falling edge
  always @(negedge clk) begin
    slot.free_valid = 0;
    slot.read_valid = 0;
    if (!reset) begin
      slot.ready = !consumer_stall && ($urandom_range(99) < ready_percent);
      if (stray_free >= 0 && reading.size() == 0) begin
        slot.free_valid  = 1;
        slot.free_buffer = $bits(slot.free_buffer)'(stray_free);
        stray_free       = -1;
      end else if (reading.size() > 0) begin
        if (reading[0].responses == reading[0].total && reading[0].next_word == reading[0].total) begin
          slot.free_valid  = 1;
          slot.free_buffer = reading[0].token.buffer;
          reading.pop_front();
          model.returned();
        end else if (reading[0].next_word < reading[0].total && !consumer_stall) begin
          int k, blk, idx;
          idx = reading[0].next_word;
          k   = 0;
          for (blk = 0; blk < CHANNEL_BLOCKS; blk++) begin
            if (reading[0].token.present[blk]) begin
              if (k == idx / PACKET_WORDS) break;
              k++;
            end
          end
          slot.read_valid  = 1;
          slot.read_buffer = reading[0].token.buffer;
          slot.read_word   = $bits(slot.read_word)'(blk * PACKET_WORDS + idx % PACKET_WORDS);
          pending_reads.push_back(idx);
          reading[0].next_word++;
        end
      end
    end else begin
      slot.ready = 0;
    end
  end

  // ---------------------------------------------------------------------------
  // Beam status
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    if (!reset) begin
      lost_seen  <= lost_seen | beam_lost;
      ahead_seen <= ahead_seen | beam_ahead;
    end
  end

  task automatic check_status(string phase);
    for (int b = 0; b < NUM_BEAMS; b++) begin
      if (beam_lost[b] !== (model.mode[b] != LIVE))
        fail($sformatf(
             "%s: beam_lost[%0d] is %b, model mode %s", phase, b, beam_lost[b], model.mode[b].name()
             ));
      if (beam_ahead[b] !== (model.synced && sdiff(model.reach[b], model.time_base) > WINDOW))
        fail($sformatf("%s: beam_ahead[%0d] is %b", phase, b, beam_ahead[b]));
    end
    if (test_name == "silent" && !lost_seen[NUM_BEAMS-1])
      fail("silent beam never showed beam_lost");
    if (test_name == "hijack" && !ahead_seen[2]) fail("beam 2 never showed beam_ahead");
    $display("  beam_lost seen %b, beam_ahead seen %b", lost_seen, ahead_seen);
  endtask

  // ---------------------------------------------------------------------------
  // Counters and log
  // ---------------------------------------------------------------------------
  initial begin
    log.ready  = 1;
    scrub.tick = 0;
    foreach (actual_counts[i, j]) actual_counts[i][j] = 0;
    foreach (logs_seen[i]) logs_seen[i] = 0;
  end

  always @(posedge clk) begin
    if (!reset) begin
      if (count.valid) begin
        if (int'(count.counter) >= NUM_COUNTERS) fail("counter id out of range");
        else actual_counts[count.counter][count.beam]++;
      end
      if (log.valid && log.ready) begin
        if (log.event_entry.unit != UNIT_ROB || log.event_entry.code > 8'd7) fail("log event");
        else logs_seen[log.event_entry.code]++;
      end
    end
  end

  always @(negedge clk) scrub.tick = ($urandom_range(15) == 0);

  task automatic drain();
    int quiet = 0;
    while (quiet < 400) begin
      @(negedge clk);
      if (slot.valid || reading.size() > 0) quiet = 0;
      else quiet++;
    end
  endtask

  // With the log stalled, every event is either written or counted as dropped.
  // The scenario has no rejoin and no beam ahead, so its events are exactly the
  // losses and resynchronizations of the model.
  task automatic check_log_drops(string phase);
    int events = 0;
    int written = 0;
    int dropped = 0;
    for (int b = 0; b < NUM_BEAMS; b++) begin
      events += model.counts[BEAM_LOST][b] + model.counts[STREAM_RESYNC][b];
      dropped += actual_counts[LOG_DROPPED][b];
    end
    foreach (logs_seen[i]) written += logs_seen[i];
    $display("%s: %0d log events, %0d written, %0d dropped", phase, events, written, dropped);
    if (written + dropped != events) fail("log events neither written nor counted as dropped");
    if (dropped == 0) fail("log_stall dropped no event");
  endtask

  task automatic check_all(string phase);
    drain();
    model.queue_drained();
    for (int b = 0; b < NUM_BEAMS; b++) begin
      if (model.expected[b].size() != 0)
        fail($sformatf(
             "%s: beam %0d still expects %0d tokens, next seq %0d",
             phase,
             b,
             model.expected[b].size(),
             model.expected[b][0].seq
             ));
    end
    if (test_name == "log_stall") check_log_drops(phase);
    for (int c = 0; c < NUM_COUNTERS; c++) begin
      counter_e id;
      id = counter_e'(c);
      if (test_name == "log_stall" && id == LOG_DROPPED) continue;
      for (int b = 0; b < NUM_BEAMS; b++) begin
        if (actual_counts[c][b] != model.counts[c][b])
          fail($sformatf(
               "%s: counter %s beam %0d is %0d, expected %0d",
               phase,
               id.name(),
               b,
               actual_counts[c][b],
               model.counts[c][b]
               ));
      end
    end
    $display("%s: %0d tokens, %0d with data, checked", phase, tokens_seen, data_tokens);
    for (int c = 0; c < NUM_COUNTERS; c++) begin
      counter_e id;
      string    line;
      id   = counter_e'(c);
      line = "";
      for (int b = 0; b < NUM_BEAMS; b++) line = {line, $sformatf(" %0d", actual_counts[c][b])};
      $display("  %-14s%s", id.name(), line);
    end
    $display("  log codes %p", logs_seen);
    check_status(phase);
  endtask

  // ---------------------------------------------------------------------------
  // Double-bit errors in the queue
  // ---------------------------------------------------------------------------
  localparam int QUEUE_W = BEAM_W + SEQ_W + BUFFER_W + CHANNEL_BLOCKS + 1;

  logic [QUEUE_W-1:0] queue_written       [int];
  int                 corrupted_beam = -1;

  // The queue RAM's words, as written, to name the slot behind a corrupted word
  always @(posedge clk) begin
    if (!reset && dut.u_queue.ram_write) begin
      queue_written[int'(dut.u_queue.write_pointer)] = dut.u_queue.push_data;
    end
  end

  // Flips two bits of the RAM word `ahead` entries behind the oldest one in RAM,
  // and with both set the same word of the queue copy too
  task automatic corrupt_queue(int ahead, bit both = 0);
    int address;
    beam_t b;
    seq_t s;
    buffer_t f;
    logic [CHANNEL_BLOCKS-1:0] p;
    logic e;
    @(negedge clk);
    if (int'(dut.u_queue.stored) <= ahead)
      fail($sformatf("queue too short for the injection: %0d stored", dut.u_queue.stored));
    address = (int'(dut.u_queue.read_pointer) + ahead) % POOL_BUFFERS;
    {b, s, f, p, e} = queue_written[address];
    dut.u_queue.u_ram.u_ram.storage[address][1] ^= 1'b1;
    dut.u_queue.u_ram.u_ram.storage[address][QUEUE_W-3] ^= 1'b1;
    if (both) begin
      dut.u_queue_tag.u_ram.u_ram.storage[address][0] ^= 1'b1;
      dut.u_queue_tag.u_ram.u_ram.storage[address][1] ^= 1'b1;
    end
    model.queue_error(int'(b), s, !both);
    corrupted_beam = int'(b);
    $display("queue entry at %0d corrupted: beam %0d seq %0d buffer %0d", address, b, s, f);
  endtask

  // Flips two bits of the queue copy alone, which must change nothing
  task automatic corrupt_queue_copy(int ahead);
    int address;
    @(negedge clk);
    if (int'(dut.u_queue_tag.stored) <= ahead) fail("queue too short for the injection");
    address = (int'(dut.u_queue_tag.read_pointer) + ahead) % POOL_BUFFERS;
    dut.u_queue_tag.u_ram.u_ram.storage[address][0] ^= 1'b1;
    dut.u_queue_tag.u_ram.u_ram.storage[address][2] ^= 1'b1;
    $display("queue copy entry at %0d corrupted", address);
  endtask

  // ---------------------------------------------------------------------------
  // Scenarios
  // ---------------------------------------------------------------------------
  `include "rob_scenarios.svh"
  `include "rob_probe.svh"

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "basic";
    cfg.max_jump     = 16'd100;
    cfg.beam_timeout = 32'd20000;
    cfg.resync_beams = 4'd2;
    model            = new(cfg.max_jump, cfg.beam_timeout, cfg.resync_beams);
    repeat (5) @(negedge clk);
    reset = 0;
    // Fresh buffers are handed out only as the pool clear after reset passes them
    idle(POOL_BUFFERS * WORDS + 16);
    probe_mode = (test_name.len() > 6 && test_name.substr(0, 5) == "probe_");
    if (probe_mode) begin
      run_probe(test_name);
    end else begin
      run_scenario(test_name);
      check_all(test_name);
    end
    if (errors == 0) $display("TEST PASSED");
    $finish;
  end

endmodule
