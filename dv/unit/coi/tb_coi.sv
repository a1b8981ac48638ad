// =============================================================================
// tb_coi.sv : coincidence veto, holdoff, queue, deadline and reset
// =============================================================================
`timescale 1ns / 1ps

module tb_coi;
  import pmt_pkg::*;

  // Counter ids and message layout from the coincidence specification
  localparam int VETOED = 0, SENT = 1, HELD_OFF = 2, DROPPED = 3, MAP_ERRORS = 4;
  localparam int RECORDS_LOST = 6, LATE = 7, DEADLINE = 8, FORCED = 9;
  localparam int CHAIN_ERRORS = 10, CHAINS_MISSING = 11;
  localparam logic [7:0] LOG_MAP_READ = 8'h01, LOG_RECORD_LOST = 8'h03, LOG_CHAIN_READ = 8'h04;
  localparam int COUNTERS = 12;
  localparam int CHAIN_ENTRIES = 64;
  localparam int WIDEST_BOX = 64;
  localparam int CLEAR_CYCLES = 2048;
  localparam int QUEUE_MESSAGES = 4;

  logic                        clk = 1'b0;
  logic                        reset;
  cfg_output_t                 cfg_output;
  logic        [NUM_BEAMS-1:0] beam_lost;
  logic        [NUM_BEAMS-1:0] beam_ahead;
  logic                        tvalid;
  logic                        tready;
  logic        [         63:0] tdata;
  logic                        tlast;
  logic        [          1:0] log_dropped;

  pmt_record_if record_in ();
  pmt_record_if record_out ();
  pmt_offer_if offer ();
  pmt_count_if count_port ();
  pmt_log_if log_port ();
  pmt_scrub_if scrub_port ();

  always #5 clk = ~clk;

  pmt_coi dut (
      .clk                  (clk),
      .reset                (reset),
      .cfg_output           (cfg_output),
      .beam_lost            (beam_lost),
      .beam_ahead           (beam_ahead),
      .record_in            (record_in.sink),
      .offer                (offer.sink),
      .record_out           (record_out.source),
      .m_axis_trigger_tvalid(tvalid),
      .m_axis_trigger_tready(tready),
      .m_axis_trigger_tdata (tdata),
      .m_axis_trigger_tlast (tlast),
      .count                (count_port.source),
      .log                  (log_port.source),
      .log_dropped          (log_dropped),
      .scrub                (scrub_port.responder)
  );

  assign record_out.ready = 1'b1;
  logic log_ready = 1'b1;
  int   dropped_seen = 0;

  assign log_port.ready  = log_ready;
  assign scrub_port.tick = 1'b0;

  // The host ring returns each record's credit in the next cycle
  always @(posedge clk) record_out.credit <= reset ? 2'd0 : 2'(record_out.valid);

  int errors = 0;

  task automatic fail(input string message);
    $display("ERROR at %0t: %s", $time, message);
    errors++;
  endtask

  // ---------------------------------------------------------------------------
  // Reference model
  // ---------------------------------------------------------------------------
  typedef logic [255:0] message_t;

  logic     [NUM_BEAMS-1:0] model_cells      [longint];
  record_t                  expected_records [        $];
  message_t                 expected_messages[        $];
  int                       expected_counts  [ COUNTERS] [NUM_BEAMS];
  bit                       model_holdoff    [NUM_BEAMS];
  seq_t                     model_last_peak  [NUM_BEAMS];
  int                       model_sequence;
  int                       model_queue;

  // Chain table, one entry per beam and chain number modulo 64
  typedef struct {
    bit   valid;
    int   tag;
    bit   settled;
    int   snr;
    seq_t end_seq;
  } chain_entry_t;

  chain_entry_t model_chains[NUM_BEAMS * CHAIN_ENTRIES];

  function automatic longint cell_key(input seq_t seq, input int trial);
    int time_bin;
    int trial_bin;
    int trial_shift;
    trial_shift = int'(cfg_output.trial_shift);
    if (trial_shift < FINE_TRIAL_W - 6) trial_shift = FINE_TRIAL_W - 6;
    time_bin  = int'(seq % 32) / (4 << cfg_output.time_shift);
    trial_bin = (trial >> trial_shift) % 64;
    return (longint'(seq / 32) * 8 + time_bin) * 64 + trial_bin;
  endfunction

  function automatic void model_reset();
    model_cells.delete();
    for (int b = 0; b < NUM_BEAMS; b++) model_holdoff[b] = 0;
    foreach (model_chains[i]) model_chains[i].valid = 0;
    model_sequence = 0;
    model_queue    = 0;
  endfunction

  function automatic void model_mark(input int beam, input seq_t seq, input int trial);
    longint key = cell_key(seq, trial);
    if (!model_cells.exists(key)) model_cells[key] = '0;
    model_cells[key][beam] = 1'b1;
  endfunction

  function automatic int beams_in(input logic [NUM_BEAMS-1:0] mask);
    int n = 0;
    for (int b = 0; b < NUM_BEAMS; b++) n += int'(mask[b]);
    return n;
  endfunction

  // Decision of one record, with the queue room the test arranges. The
  // record carries its chain number in coincidence_count, as the testbench
  // sends it.
  function automatic void model_decide(input record_t record, input bit unknown = 0,
                                       input bit chain_error = 0);
    record_t  result = record;
    longint   key = cell_key(record.peak_seq, int'(record.peak_trial));
    int       beam = int'(record.beam);
    int       count = unknown ? 0 : model_cells.exists(key) ? beams_in(model_cells[key]) : 0;
    bit       vetoed = !unknown && count > int'(cfg_output.veto_beams);
    bit       candidate = !unknown && record.flags[RECORD_FLAG_TRIGGERED];
    bit       continuation = record.flags[RECORD_FLAG_CONTINUATION];
    int       chain = continuation ? int'(record.coincidence_count) : int'(record.record_sequence);
    int       index = beam * CHAIN_ENTRIES + chain % CHAIN_ENTRIES;
    int       snr = int'($signed(record.snr));
    bit       suppressed = 0;
    bit       on_own = 1;
    bit       held;
    bit       queued = 0;
    message_t message;
    seq_t     distance = record.peak_seq - model_last_peak[beam];

    // Chain
    if (continuation && chain_error) begin
      on_own = 0;
      expected_counts[CHAIN_ERRORS][beam]++;
    end else if (continuation && !(model_chains[index].valid &&
                                   model_chains[index].tag == chain / CHAIN_ENTRIES)) begin
      expected_counts[CHAINS_MISSING][beam]++;
    end else if (continuation && model_chains[index].settled && $signed(
            record.peak_seq - model_chains[index].end_seq
        ) <= WIDEST_BOX && snr <= model_chains[index].snr) begin
      suppressed = 1;
      on_own = 0;
    end

    held = model_holdoff[beam] && distance < 32'(cfg_output.trigger_holdoff);
    result.coincidence_count = 16'(count);
    result.flags[RECORD_FLAG_VETOED] = vetoed;
    result.flags[RECORD_FLAG_TRIGGERED] = 1'b0;
    result.flags[RECORD_FLAG_COUNT_UNKNOWN] = unknown;
    if (unknown) expected_counts[MAP_ERRORS][beam]++;
    if (vetoed) expected_counts[VETOED][beam]++;
    if (suppressed && record.flags[RECORD_FLAG_TRIGGERED]) begin
      expected_counts[HELD_OFF][beam]++;
    end else if (candidate && !vetoed && on_own) begin
      if (held) begin
        expected_counts[HELD_OFF][beam]++;
      end else if (model_queue >= QUEUE_MESSAGES) begin
        expected_counts[DROPPED][beam]++;
        model_sequence++;
      end else begin
        queued = 1;
        result.flags[RECORD_FLAG_TRIGGERED] = 1'b1;
        model_holdoff[beam] = 1;
        model_last_peak[beam] = record.peak_seq;
        model_queue++;
        message[63:0] = {record.peak_seq, 8'h01, record.beam, 16'(model_sequence)};
        message[127:64] = {
          result.coincidence_count, result.flags, record.width_index, record.snr, record.peak_trial
        };
        message[191:128] = {record.end_seq, record.start_seq};
        message[255:192] = {
          record.record_sequence,
          16'(2 * int'(record.peak_trial)),
          32'(record.start_seq - 32'(2 * int'(record.trial_last)))
        };
        expected_messages.push_back(message);
        expected_counts[SENT][beam]++;
        model_sequence++;
      end
    end
    if (suppressed) begin
      model_chains[index].end_seq = record.end_seq;
    end else begin
      model_chains[index].valid = 1;
      model_chains[index].tag = chain / CHAIN_ENTRIES;
      model_chains[index].settled = vetoed || unknown || chain_error ||
          (candidate && on_own && held) || queued;
      model_chains[index].snr = snr;
      model_chains[index].end_seq = record.end_seq;
    end
    expected_records.push_back(result);
  endfunction

  // ---------------------------------------------------------------------------
  // Clustering side of the unit
  // ---------------------------------------------------------------------------
  int record_sequence[NUM_BEAMS];
  longint cycle = 0;
  longint last_done_cycle;
  longint tvalid_cycle;
  logic tvalid_before;

  // Cycle of the clock edge that samples each input, and of each TVALID rise
  always @(posedge clk) begin
    cycle++;
    if (tvalid && !tvalid_before) tvalid_cycle = cycle;
    tvalid_before = tvalid;
  end

  task automatic idle_inputs();
    record_in.valid   = 1'b0;
    record_in.record  = '0;
    record_in.chain   = '0;
    offer.offer_valid = 1'b0;
    offer.offer       = '0;
    offer.mark_valid  = 1'b0;
    offer.mark        = '0;
    offer.block_done  = 1'b0;
    offer.done_beam   = '0;
    offer.done_block  = '0;
  endtask

  task automatic send_mark(input int beam, input seq_t seq, input int trial);
    @(negedge clk);
    offer.mark_valid = 1'b1;
    offer.mark = '{beam: beam_t'(beam), seq: seq, trial: fine_trial_t'(trial)};
    model_mark(beam, seq, trial);
    @(negedge clk);
    offer.mark_valid = 1'b0;
  endtask

  function automatic record_t make_record(input int beam, input seq_t peak, input int trial,
                                          input bit triggered);
    record_t record = '0;
    record.peak_seq = peak;
    record.start_seq = peak - 3;
    record.end_seq = peak + 2;
    record.peak_trial = 16'(trial);
    record.trial_first = 16'(trial > 2 ? trial - 2 : 0);
    record.trial_last = 16'(trial + 3);
    record.snr = triggered ? 16'h0640 : 16'h0400;
    record.beam = 8'(beam);
    record.width_index = 8'd2;
    record.min_valid_fraction = 8'd255;
    record.flags[RECORD_FLAG_TRIGGERED] = triggered;
    record.member_count = 16'd5;
    record.record_sequence = 16'(record_sequence[beam]);
    record_sequence[beam]++;
    return record;
  endfunction

  // Records are queued for the model in the order their beam-block is decided
  record_t group_records[$];

  task automatic send_record(input record_t record);
    @(negedge clk);
    record_in.valid = 1'b1;
    record_in.record = record;
    record_in.record.coincidence_count = '0;
    record_in.chain = record.coincidence_count;
    offer.offer_valid = record.flags[RECORD_FLAG_TRIGGERED];
    offer.offer = '{
        beam: beam_t'(record.beam),
        peak_seq: record.peak_seq,
        peak_trial: fine_trial_t'(record.peak_trial),
        width_index: width_index_t'(record.width_index),
        snr: record.snr
    };
    @(negedge clk);
    record_in.valid   = 1'b0;
    offer.offer_valid = 1'b0;
  endtask

  task automatic send_done(input int beam, input block_t block);
    repeat (3) @(negedge clk);
    offer.block_done = 1'b1;
    offer.done_beam  = beam_t'(beam);
    offer.done_block = block;
    last_done_cycle  = cycle + 1;
    @(negedge clk);
    offer.block_done = 1'b0;
  endtask

  // One beam-block: its records, then its end
  task automatic beam_block(input int beam, input block_t block, input record_t records[$]);
    foreach (records[i]) send_record(records[i]);
    send_done(beam, block);
  endtask

  // ---------------------------------------------------------------------------
  // Output monitors
  // ---------------------------------------------------------------------------
  record_t    seen_records [       $];
  message_t   seen_messages[       $];
  message_t   assembling;
  int         beat_index;
  int         seen_counts  [COUNTERS] [NUM_BEAMS];
  log_event_t seen_logs    [       $];

  always @(posedge clk) begin
    if (reset) begin
      beat_index <= 0;
    end else begin
      if (record_out.valid) seen_records.push_back(record_out.record);
      if (tvalid && tready) begin
        assembling[beat_index*64+:64] = tdata;
        if (tlast !== (beat_index == 3)) fail("TLAST on the wrong beat");
        if (tlast) begin
          seen_messages.push_back(assembling);
          beat_index <= 0;
        end else begin
          beat_index <= beat_index + 1;
        end
      end
      if (count_port.valid && int'(count_port.counter) < COUNTERS) begin
        seen_counts[count_port.counter][count_port.beam]++;
      end
      if (log_port.valid && log_port.ready) seen_logs.push_back(log_port.event_entry);
      dropped_seen += int'(log_dropped);
    end
  end

  task automatic compare_outputs(input string phase);
    $display("%s: %0d records, %0d messages", phase, seen_records.size(), seen_messages.size());
    if (seen_records.size() != expected_records.size()) begin
      fail($sformatf(
           "%s: %0d records, expected %0d", phase, seen_records.size(), expected_records.size()));
    end
    foreach (expected_records[i]) begin
      if (i < seen_records.size() && seen_records[i] !== expected_records[i]) begin
        fail($sformatf(
             "%s: record %0d is %h, expected %h", phase, i, seen_records[i], expected_records[i]));
      end
    end
    if (seen_messages.size() != expected_messages.size()) begin
      fail($sformatf(
           "%s: %0d messages, expected %0d", phase, seen_messages.size(), expected_messages.size()
           ));
    end
    foreach (expected_messages[i]) begin
      if (i < seen_messages.size() && seen_messages[i] !== expected_messages[i]) begin
        fail($sformatf(
             "%s: message %0d is %h, expected %h", phase, i, seen_messages[i], expected_messages[i]
             ));
      end
    end
    for (int id = 0; id < COUNTERS; id++) begin
      if (id == LATE || id == DEADLINE) continue;
      for (int b = 0; b < NUM_BEAMS; b++) begin
        if (seen_counts[id][b] != expected_counts[id][b]) begin
          fail($sformatf(
               "%s: counter %0d beam %0d is %0d, expected %0d",
               phase,
               id,
               b,
               seen_counts[id][b],
               expected_counts[id][b]
               ));
        end
      end
    end
    seen_records.delete();
    expected_records.delete();
    seen_messages.delete();
    expected_messages.delete();
  endtask

  task automatic settle();
    repeat (100) @(negedge clk);
    model_queue = 0;
  endtask

  // ---------------------------------------------------------------------------
  // Scenarios
  // ---------------------------------------------------------------------------
  function automatic seq_t at(input int block, input int sample);
    return seq_t'(32 * block + sample);
  endfunction

  // Marks of block B, then every beam closes B + 1 with its records
  task automatic pulse_and_veto();
    record_t pulse[$];
    record_t rfi[$];
    record_t decided[$];
    record_t none[$];

    // Block 10: a pulse in beam 0, interference in every beam
    send_mark(0, at(10, 5), 40);
    send_mark(0, at(10, 6), 41);
    for (int b = 0; b < NUM_BEAMS; b++) begin
      send_mark(b, at(10, 20), 10);
      send_mark(b, at(10, 21), 11);
    end
    for (int b = 0; b < NUM_BEAMS; b++) beam_block(b, 10, none);

    // Block 11 closes the clusters of block 10
    pulse.push_back(make_record(0, at(10, 5), 40, 1));
    pulse.push_back(make_record(0, at(10, 20), 10, 1));
    beam_block(0, 11, pulse);
    decided = pulse;
    for (int b = 1; b < NUM_BEAMS; b++) begin
      rfi.delete();
      rfi.push_back(make_record(b, at(10, 21), 11, b == 2));
      beam_block(b, 11, rfi);
      decided.push_back(rfi[0]);
    end

    // Decided once the last beam ends block 11, in block_done order
    foreach (decided[i]) model_decide(decided[i]);
    settle();
    $display("block_done to TVALID: %0d cycles", tvalid_cycle - last_done_cycle);
    if (tvalid_cycle - last_done_cycle != 11) fail("block_done to TVALID is not 11 cycles");
    compare_outputs("pulse and veto");
  endtask

  task automatic holdoff_and_queue();
    record_t records[$];
    record_t none[$];

    // Beam 1: two pulses 5 spectra apart, the second held off
    send_mark(1, at(20, 1), 60);
    send_mark(1, at(20, 6), 100);
    for (int b = 0; b < NUM_BEAMS; b++) beam_block(b, 20, none);
    records.push_back(make_record(1, at(20, 1), 60, 1));
    records.push_back(make_record(1, at(20, 6), 100, 1));
    beam_block(1, 21, records);
    foreach (records[i]) model_decide(records[i]);
    for (int b = 0; b < NUM_BEAMS; b++) if (b != 1) beam_block(b, 21, none);
    settle();
    compare_outputs("holdoff");

    // Backpressure: six pulses in beam 2, each past the holdoff
    tready = 1'b0;
    records.delete();
    for (int i = 0; i < 6; i++) begin
      send_mark(2, at(30 + i, 4), 20 + 8 * i);
    end
    for (int i = 0; i < 6; i++) begin
      for (int b = 0; b < NUM_BEAMS; b++) beam_block(b, block_t'(30 + i), none);
    end
    for (int i = 0; i < 6; i++) records.push_back(make_record(2, at(30 + i, 4), 20 + 8 * i, 1));
    beam_block(2, 36, records);
    foreach (records[i]) model_decide(records[i]);
    for (int b = 0; b < NUM_BEAMS; b++) if (b != 2) beam_block(b, 36, none);
    repeat (50) @(negedge clk);
    tready = 1'b1;
    settle();
    compare_outputs("backpressure");
  endtask

  // Chains of continuations. A record carries its chain number in
  // coincidence_count on its way to send_record and model_decide.
  record_t pending[NUM_BEAMS][$];

  function automatic record_t chain_record(input int beam, input seq_t peak, input int trial,
                                           input bit triggered, input int snr, input seq_t end_seq,
                                           input bit continuation = 0, input int chain = 0);
    record_t record = make_record(beam, peak, trial, triggered);
    record.snr = 16'(snr);
    record.end_seq = end_seq;
    record.flags[RECORD_FLAG_CONTINUATION] = continuation;
    record.coincidence_count = 16'(chain);
    return record;
  endfunction

  // Every beam ends the block with its pending records, in beam order
  task automatic close_block(input block_t block);
    for (int b = 0; b < NUM_BEAMS; b++) begin
      beam_block(b, block, pending[b]);
      foreach (pending[b][i]) model_decide(pending[b][i]);
      pending[b].delete();
    end
  endtask

  task automatic chain_rule();
    record_t head;
    record_t tail;
    int      address;

    // Split tail after a vetoed head: C1 is not offered, C2 continues C1 and
    // only beam 0 marks its cell
    for (int b = 0; b < NUM_BEAMS; b++) send_mark(b, at(80, 10), 20);
    close_block(80);
    head = chain_record(0, at(80, 10), 20, 1, 30 * 128, at(80, 12));
    pending[0].push_back(head);
    for (int b = 1; b < NUM_BEAMS; b++) pending[b].push_back(make_record(b, at(80, 10), 20, 0));
    send_mark(0, at(81, 20), 22);
    close_block(81);
    pending[0].push_back(chain_record(
                         0, at(81, 20), 22, 0, 9 * 128, at(81, 21), 1, int'(head.record_sequence)));
    send_mark(0, at(82, 5), 22);
    close_block(82);
    pending[0].push_back(chain_record(
                         0, at(82, 5), 22, 1, 1088, at(82, 6), 1, int'(head.record_sequence)));
    close_block(83);
    settle();
    compare_outputs("split tail after a veto");

    // A tail that outlasts the head's span: C2 lies beyond the head's end
    // plus 64 but within that of C1, which moved the chain's end
    for (int b = 0; b < NUM_BEAMS; b++) send_mark(b, at(130, 28), 20);
    close_block(130);
    head = chain_record(1, at(130, 28), 20, 1, 30 * 128, at(131, 31));
    for (int b = 0; b < NUM_BEAMS; b++) begin
      if (b == 1) pending[b].push_back(head);
      else pending[b].push_back(make_record(b, at(130, 28), 20, 0));
    end
    send_mark(1, at(132, 5), 21);
    close_block(131);
    close_block(132);
    pending[1].push_back(
        chain_record(1, at(132, 5), 21, 0, 9 * 128, at(133, 20), 1, int'(head.record_sequence)));
    send_mark(1, at(134, 18), 22);
    close_block(133);
    close_block(134);
    pending[1].push_back(chain_record(
                         1, at(134, 18), 22, 1, 1344, at(134, 19), 1, int'(head.record_sequence)));
    close_block(135);
    settle();
    compare_outputs("tail beyond the head's span");

    // A head held off by the pulse before it, then its continuation
    send_mark(1, at(90, 2), 60);
    send_mark(1, at(90, 10), 100);
    close_block(90);
    pending[1].push_back(make_record(1, at(90, 2), 60, 1));
    head = chain_record(1, at(90, 10), 100, 1, 16'h0640, at(90, 12));
    pending[1].push_back(head);
    send_mark(1, at(91, 4), 100);
    close_block(91);
    pending[1].push_back(chain_record(
                         1, at(91, 4), 100, 1, 16'h0600, at(91, 5), 1, int'(head.record_sequence)));
    close_block(92);
    settle();
    compare_outputs("held-off head");

    // A weaker pulse beyond the span of a vetoed head
    for (int b = 0; b < NUM_BEAMS; b++) send_mark(b, at(100, 10), 40);
    close_block(100);
    head = chain_record(3, at(100, 10), 40, 1, 40 * 128, at(100, 12));
    for (int b = 0; b < NUM_BEAMS - 1; b++)
      pending[b].push_back(make_record(b, at(100, 10), 40, 1));
    pending[3].push_back(head);
    send_mark(3, at(102, 20), 42);
    close_block(101);
    close_block(102);
    pending[3].push_back(
        chain_record(3, at(102, 20), 42, 1, 12 * 128, at(102, 22), 1, int'(head.record_sequence)));
    close_block(103);
    settle();
    compare_outputs("pulse beyond the span");

    // A weak head, then a continuation that crosses the threshold once
    send_mark(2, at(110, 5), 70);
    close_block(110);
    head = chain_record(2, at(110, 5), 70, 0, 7 * 128, at(110, 7));
    pending[2].push_back(head);
    send_mark(2, at(111, 3), 72);
    close_block(111);
    pending[2].push_back(
        chain_record(2, at(111, 3), 72, 1, 12 * 128, at(111, 6), 1, int'(head.record_sequence)));
    send_mark(2, at(112, 1), 72);
    close_block(112);
    pending[2].push_back(
        chain_record(2, at(112, 1), 72, 1, 11 * 128, at(112, 2), 1, int'(head.record_sequence)));
    close_block(113);
    settle();
    compare_outputs("threshold crossed by a continuation");

    // Two continuations of one chain in one beam-block: the second sees the
    // entry that the first wrote in the cycle before
    send_mark(2, at(150, 5), 90);
    close_block(150);
    head = chain_record(2, at(150, 5), 90, 0, 7 * 128, at(150, 7));
    pending[2].push_back(head);
    send_mark(2, at(151, 2), 91);
    send_mark(2, at(151, 25), 93);
    close_block(151);
    pending[2].push_back(
        chain_record(2, at(151, 2), 91, 1, 12 * 128, at(151, 4), 1, int'(head.record_sequence)));
    pending[2].push_back(
        chain_record(2, at(151, 25), 93, 1, 11 * 128, at(151, 27), 1, int'(head.record_sequence)));
    close_block(152);
    settle();
    compare_outputs("two continuations in one beam-block");

    // The same with one, two and three other records between them, which
    // reach the second through the write forwarding
    for (int between = 1; between <= 3; between++) begin
      int block = 160 + 10 * between;
      send_mark(3, at(block, 5), 90);
      close_block(block_t'(block));
      head = chain_record(3, at(block, 5), 90, 0, 7 * 128, at(block, 7));
      pending[3].push_back(head);
      close_block(block_t'(block + 1));
      pending[3].push_back(
          chain_record(
          3, at(block + 2, 2), 91, 1, 12 * 128, at(block + 2, 4), 1, int'(head.record_sequence)));
      for (int i = 0; i < between; i++) begin
        pending[3].push_back(make_record(3, at(block + 2, 6 + 4 * i), 20 + 10 * i, 0));
      end
      pending[3].push_back(
          chain_record(
          3, at(block + 2, 25), 93, 1, 11 * 128, at(block + 2, 27), 1, int'(head.record_sequence)));
      close_block(block_t'(block + 2));
      settle();
      compare_outputs($sformatf("continuations %0d records apart", between + 1));
    end

    // Double-bit error in the chain entry of a head: its continuation gets
    // no message and is logged
    send_mark(0, at(120, 3), 30);
    close_block(120);
    head = make_record(0, at(120, 3), 30, 1);
    pending[0].push_back(head);
    send_mark(0, at(121, 20), 31);
    close_block(121);
    settle();
    address = int'(head.record_sequence) % CHAIN_ENTRIES;
    dut.u_judge.u_chain.u_ram.u_ram.storage[address] ^= 'b110;
    tail =
        chain_record(0, at(121, 20), 31, 1, 14 * 128, at(121, 21), 1, int'(head.record_sequence));
    pending[0].push_back(tail);
    seen_logs.delete();
    beam_block(0, 122, pending[0]);
    model_decide(tail, 0, 1);
    pending[0].delete();
    for (int b = 1; b < NUM_BEAMS; b++) beam_block(b, 122, pending[b]);
    settle();
    compare_outputs("chain entry error");
    if (seen_logs.size() != 1 || seen_logs[0].code != LOG_CHAIN_READ || seen_logs[0].beam != 8'd0 ||
        seen_logs[0].info != {head.record_sequence, 16'd121}) begin
      fail($sformatf("chain entry error: %0d log entries, first %p", seen_logs.size(), seen_logs[0]
           ));
    end
  endtask

  task automatic deadline_and_lost();
    record_t records         [$];
    record_t none            [$];
    int      late_before;
    int      deadline_before;

    // Beam 3 stays silent in block 40: decided at the deadline
    late_before = 0;
    deadline_before = 0;
    for (int b = 0; b < NUM_BEAMS; b++) begin
      late_before += seen_counts[LATE][b];
      deadline_before += seen_counts[DEADLINE][b];
    end
    cfg_output.decide_deadline = 300;
    send_mark(0, at(40, 9), 70);
    records.push_back(make_record(0, at(40, 9), 70, 1));
    beam_block(0, 40, records);
    model_decide(records[0]);
    for (int b = 1; b < NUM_BEAMS - 1; b++) beam_block(b, 40, none);
    repeat (100) @(negedge clk);
    if (seen_records.size() != 0) fail("deadline: decided before the deadline");
    repeat (300) @(negedge clk);
    compare_outputs("deadline");
    begin
      int late_now = 0;
      int deadline_now = 0;
      for (int b = 0; b < NUM_BEAMS; b++) begin
        late_now += seen_counts[LATE][b];
        deadline_now += seen_counts[DEADLINE][b];
      end
      if (deadline_now - deadline_before != 1) fail("deadline: blocks_deadline did not count once");
      if (late_now - late_before != 2) fail("deadline: blocks_late did not count twice");
    end

    // Beam 3 lost: block 41 is decided without it
    beam_lost[3] = 1'b1;
    records.delete();
    records.push_back(make_record(1, at(41, 2), 90, 1));
    beam_block(1, 41, records);
    model_decide(records[0]);
    for (int b = 0; b < NUM_BEAMS - 1; b++) if (b != 1) beam_block(b, 41, none);
    repeat (60) @(negedge clk);
    compare_outputs("lost beam");
    beam_lost[3] = 1'b0;
    cfg_output.decide_deadline = 32'h0010_0000;
  endtask

  // Double-bit errors in a map word and in the record queue
  task automatic double_bit_errors();
    record_t records [$];
    record_t none    [$];
    int      address;
    int      slot;

    send_mark(0, at(45, 9), 70);
    for (int b = 0; b < NUM_BEAMS; b++) beam_block(b, 45, none);
    repeat (10) @(negedge clk);
    address = 512 * (45 % 4) + 64 * (9 / 4) + (70 >> 4);
    dut.u_map.u_ram.u_ram.storage[address] ^= 'b101;
    records.push_back(make_record(0, at(45, 9), 70, 1));
    records.push_back(make_record(0, at(45, 12), 90, 1));
    beam_block(0, 46, records);
    slot = int'(dut.u_decide.hold_write_pointer) - 1;
    dut.u_decide.u_hold_ram.u_ram.storage[slot] ^= 'b11000;
    model_decide(records[0], 1);
    expected_counts[RECORDS_LOST][0]++;
    for (int b = 1; b < NUM_BEAMS; b++) beam_block(b, 46, none);
    seen_logs.delete();
    settle();
    compare_outputs("double-bit errors");
    if (seen_logs.size() != 2) begin
      fail($sformatf("double-bit errors: %0d log entries, expected 2", seen_logs.size()));
    end else begin
      if (seen_logs[0].unit != UNIT_COI || seen_logs[0].code != LOG_MAP_READ ||
          seen_logs[0].info != {5'd0, 11'(address), 16'd45}) begin
        fail($sformatf("double-bit errors: map entry %p", seen_logs[0]));
      end
      if (seen_logs[1].code != LOG_RECORD_LOST || seen_logs[1].info != 32'd46) begin
        fail($sformatf("double-bit errors: record entry %p", seen_logs[1]));
      end
    end
  endtask

  // Six records lost in one beam-block while the log port is held: four
  // entries fit the log queue and the other two are reported as dropped
  task automatic log_drops();
    record_t records[$];
    record_t none   [$];
    int      first;

    log_ready = 1'b0;
    seen_logs.delete();
    dropped_seen = 0;
    for (int b = 0; b < NUM_BEAMS; b++) beam_block(b, 140, none);
    first = int'(dut.u_decide.hold_write_pointer);
    for (int i = 0; i < 6; i++) records.push_back(make_record(1, at(140, 2 + 4 * i), 10 * i, 0));
    beam_block(1, 141, records);
    for (int i = 0; i < 6; i++) begin
      dut.u_decide.u_hold_ram.u_ram.storage[(first+i)%pmt_coi_pkg::HOLD_DEPTH] ^= 'b11000;
      expected_counts[RECORDS_LOST][1]++;
    end
    for (int b = 0; b < NUM_BEAMS; b++) if (b != 1) beam_block(b, 141, none);
    repeat (50) @(negedge clk);
    log_ready = 1'b1;
    settle();
    compare_outputs("log drops");
    if (seen_logs.size() != 4 || dropped_seen != 2) begin
      fail($sformatf(
           "log drops: %0d entries logged and %0d dropped, expected 4 and 2",
           seen_logs.size(),
           dropped_seen
           ));
    end
  endtask

  // Double-bit error in a beam-block descriptor held in the queue RAM
  task automatic damaged_descriptor();
    record_t records [NUM_BEAMS] [$];
    record_t none    [        $];
    int      address;

    for (int b = 0; b < NUM_BEAMS - 1; b++) begin
      send_mark(b, at(70, 4 + 8 * b), 20 + 16 * b);
      records[b].push_back(make_record(b, at(70, 4 + 8 * b), 20 + 16 * b, 1));
    end

    // Beam 3 holds the head, so beam 2's descriptor waits in the RAM
    for (int b = 0; b < NUM_BEAMS - 1; b++) beam_block(b, 70, records[b]);
    repeat (5) @(negedge clk);
    if (dut.u_decide.u_group_queue.ram_count != 1) fail("descriptor: beam 2 not in the queue RAM");
    address = (int'(dut.u_decide.u_group_queue.ram_write_address) + NUM_BEAMS * 2 - 3) %
        (NUM_BEAMS * 2 - 2);
    dut.u_decide.u_group_queue.u_ram.u_ram.storage[address] ^= 'b1001;

    model_decide(records[0][0]);
    model_decide(records[1][0]);
    expected_counts[RECORDS_LOST][2]++;
    expected_counts[FORCED][2]++;
    seen_logs.delete();
    beam_block(NUM_BEAMS - 1, 70, none);
    settle();
    compare_outputs("damaged descriptor");
    if (seen_logs.size() != 1 || seen_logs[0].code != LOG_RECORD_LOST || seen_logs[0].beam != 8'd2 ||
        seen_logs[0].info != 32'd0) begin
      fail($sformatf("damaged descriptor: %0d log entries, first %p", seen_logs.size(), seen_logs[0]
           ));
    end
  endtask

  // A core reset while a message is half sent
  task automatic reset_mid_message();
    record_t records[$];
    record_t none   [$];
    int      beats;

    tready = 1'b0;
    send_mark(0, at(50, 3), 30);
    records.push_back(make_record(0, at(50, 3), 30, 1));
    beam_block(0, 50, records);
    for (int b = 1; b < NUM_BEAMS; b++) beam_block(b, 50, none);
    repeat (20) @(negedge clk);
    if (!tvalid) fail("reset: no message waiting");
    beats = 0;
    while (beats < 2) begin
      @(negedge clk);
      tready = 1'b1;
      @(posedge clk);
      if (tvalid) beats++;
    end
    @(negedge clk);
    tready = 1'b0;
    reset  = 1'b1;
    #1;
    if (tvalid) fail("reset: TVALID high in the first cycle of reset");
    repeat (4) @(negedge clk);
    reset  = 1'b0;
    tready = 1'b1;
    seen_messages.delete();
    seen_records.delete();
    model_reset();
    for (int b = 0; b < NUM_BEAMS; b++) record_sequence[b] = 0;
    repeat (CLEAR_CYCLES + 10) begin
      @(negedge clk);
      if (tvalid) fail("reset: TVALID after reset without a message");
    end

    // After the clear the unit works from a clean state
    records.delete();
    send_mark(2, at(60, 7), 50);
    records.push_back(make_record(2, at(60, 7), 50, 1));
    for (int b = 0; b < NUM_BEAMS; b++) begin
      if (b == 2) beam_block(b, 60, records);
      else beam_block(b, 60, none);
    end
    model_decide(records[0]);
    settle();
    compare_outputs("after reset");
  endtask

  // ---------------------------------------------------------------------------
  // Main
  // ---------------------------------------------------------------------------
  initial begin
    cfg_output                 = '0;
    cfg_output.veto_beams      = 8'd2;
    cfg_output.decide_deadline = 32'h0010_0000;
    cfg_output.trigger_holdoff = 16'd16;
    cfg_output.time_shift      = 2'd0;
    cfg_output.trial_shift     = 4'd4;
    beam_lost                  = '0;
    beam_ahead                 = '0;
    tready                     = 1'b1;
    idle_inputs();
    model_reset();
    for (int b = 0; b < NUM_BEAMS; b++) record_sequence[b] = 0;
    reset = 1'b1;
    repeat (5) @(negedge clk);
    reset = 1'b0;
    repeat (5) @(negedge clk);
    if (record_in.ready) fail("record port ready during the map clear");
    repeat (CLEAR_CYCLES) @(negedge clk);
    if (!record_in.ready) fail("record port not ready after the map clear");

    pulse_and_veto();
    holdoff_and_queue();
    deadline_and_lost();
    double_bit_errors();
    damaged_descriptor();
    chain_rule();
    log_drops();
    reset_mid_message();

    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED with %0d errors", errors);
    $finish;
  end

  // Cycle watchdog
  initial begin
    repeat (200000) @(posedge clk);
    $display("TEST FAILED: watchdog");
    $finish;
  end

endmodule
