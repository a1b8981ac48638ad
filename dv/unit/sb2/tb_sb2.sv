// =============================================================================
// tb_sb2.sv : pmt_sb2 against the stage-2 delay-table model
// =============================================================================

module tb_sb2;
  import pmt_pkg::*;
  import pmt_sb_pkg::*;

  // The longest wait for outputs is 34,090 cycles (sb2_throughput)
  localparam int WATCHDOG = 200_000;

  logic clk = 1'b0;
  logic cleared;
  logic reset;
  logic busy;
  cfg_memory_t cfg_memory;

  always #1 clk = ~clk;

  pmt_token_if token_in ();
  pmt_token_if done_out ();
  pmt_window_read_if window_read ();
  pmt_fine_if fine ();
  pmt_table_if delay_table ();
  pmt_count_if count ();
  pmt_log_if log ();
  pmt_scrub_if scrub ();

  pmt_sb2 dut (
      .clk        (clk),
      .reset      (reset),
      .cfg_memory (cfg_memory),
      .token      (token_in),
      .window_read(window_read),
      .fine       (fine),
      .done       (done_out),
      .delay_table(delay_table),
      .count      (count),
      .log        (log),
      .scrub      (scrub),
      .busy       (busy),
      .cleared    (cleared)
  );

  // ---------------------------------------------------------------------------
  // Test inputs
  // ---------------------------------------------------------------------------
  string        directory;
  string        scenario;
  int           token_beam               [$];
  logic  [26:0] token_block              [$];
  int           token_bank               [$];
  int           token_epoch              [$];
  logic  [31:0] epoch_seq                [int];
  logic  [15:0] table_address            [$];
  logic  [31:0] table_data               [$];
  bit           poison                   [string];
  bit           bad_beats                [string];
  int           expected_beam            [$];
  logic  [26:0] expected_block           [$];
  int           expected_trial           [$];
  int           expected_sample          [$];
  logic  [26:0] expected_value           [$];
  int           deepest;
  int           max_delay;
  int           expected_invalid;
  bit           ecc_enable = 1'b0;
  int           reset_after = 0;
  int           reload_after = 0;
  int           ecc_beam;
  logic  [26:0] ecc_block;
  int           ecc_group;
  int           ecc_subband;
  int           table_corrupt_entry = -1;
  int           table_corrupt_copies = 0;
  int           errors = 0;

  function automatic string ring_key(input int beam, input int subband, input int trial,
                                     input logic [31:0] seq);
    return $sformatf("%0d_%0d_%0d_%08x", beam, subband, trial, seq);
  endfunction

  task automatic fail(input string reason);
    $display("TEST FAILED: %s", reason);
    $fatal(1, reason);
  endtask

  task automatic read_inputs();
    int           file;
    int           beam;
    int           bank;
    int           epoch;
    int           kind;
    int           subband;
    int           trial;
    int           sample;
    logic  [31:0] seq;
    logic  [26:0] block;
    logic  [26:0] value;
    logic  [15:0] address;
    logic  [31:0] data;
    string        key;

    file = $fopen({directory, "/delay.txt"}, "r");
    if (file == 0) fail("delay.txt missing");
    while ($fscanf(
        file, "%h %h", address, data
    ) == 2) begin
      table_address.push_back(address);
      table_data.push_back(data);
    end
    $fclose(file);

    file = $fopen({directory, "/tokens.txt"}, "r");
    while ($fscanf(
        file, "%d %h %d %d", beam, block, bank, epoch
    ) == 4) begin
      token_beam.push_back(beam);
      token_block.push_back(block);
      token_bank.push_back(bank);
      token_epoch.push_back(epoch);
      if (epoch != 0) epoch_seq[beam] = {block, 5'd0};
    end
    $fclose(file);

    file = $fopen({directory, "/poison.txt"}, "r");
    while ($fscanf(
        file, "%d %d %d %d %h", kind, beam, subband, trial, seq
    ) == 5) begin
      if (kind == 0) poison[ring_key(beam, subband, trial, seq)] = 1'b1;
      else bad_beats[ring_key(beam, subband, trial, seq)] = 1'b1;
    end
    $fclose(file);

    file = $fopen({directory, "/expected.txt"}, "r");
    while ($fscanf(
        file, "%d %h %d %d %h", beam, block, trial, sample, value
    ) == 5) begin
      expected_beam.push_back(beam);
      expected_block.push_back(block);
      expected_trial.push_back(trial);
      expected_sample.push_back(sample);
      expected_value.push_back(value);
    end
    $fclose(file);

    file = $fopen({directory, "/meta.txt"}, "r");
    void'($fscanf(file, "%d %d %d", deepest, max_delay, expected_invalid));
    while ($fscanf(
        file, "%s", key
    ) == 1) begin
      if (key == "ecc") begin
        void'($fscanf(file, "%d %h %d %d", ecc_beam, ecc_block, ecc_group, ecc_subband));
        ecc_enable = 1'b1;
      end else if (key == "table_corrupt") begin
        void'($fscanf(file, "%h %d", table_corrupt_entry, table_corrupt_copies));
      end else if (key == "reset_after") begin
        void'($fscanf(file, "%d", reset_after));
      end else if (key == "reload_after") begin
        void'($fscanf(file, "%d", reload_after));
      end
    end
    $fclose(file);
    $display("inputs: %0d table words, %0d tokens, %0d fine samples", table_address.size(),
             token_beam.size(), expected_value.size());
  endtask

  // ---------------------------------------------------------------------------
  // Subband ring stub contents
  // ---------------------------------------------------------------------------
  function automatic logic [31:0] ring_hash(input int beam, input int subband, input int trial,
                                            input logic [31:0] seq);
    logic [31:0] h;
    h = (32'(beam) * 32'h9E3779B1) ^ (32'(subband) * 32'h85EBCA77) ^ (32'(trial) * 32'hC2B2AE3D)
        ^ (seq * 32'h27D4EB2F);
    h = h ^ (h >> 15);
    h = h * 32'h2C1B3C6D;
    h = h ^ (h >> 12);
    h = h * 32'h297A2D39;
    h = h ^ (h >> 15);
    return h;
  endfunction

  function automatic logic [15:0] ring_sample(input int beam, input int subband, input int trial,
                                              input logic [31:0] seq);
    logic [31:0] h;
    logic [31:0] difference;
    int          total;
    int          samples;
    difference = seq - epoch_seq[beam];
    if (difference[31]) return 16'h0000;
    if (poison.exists(ring_key(beam, subband, trial, seq))) return 16'h003F;
    h       = ring_hash(beam, subband, trial, seq);
    samples = int'(h % 33);
    total   = int'((h >> 8) % 1017) - 508;
    return {10'(total), 6'(samples)};
  endfunction

  // ---------------------------------------------------------------------------
  // Table loading
  // ---------------------------------------------------------------------------
  task automatic table_write(input logic bank, input logic [15:0] address, input logic [31:0] data);
    @(negedge clk);
    delay_table.write_valid   = 1'b1;
    delay_table.write_bank    = bank;
    delay_table.write_address = address;
    delay_table.write_data    = data;
    @(negedge clk);
    delay_table.write_valid = 1'b0;
  endtask

  task automatic load_table(input logic bank, input int deep_base, input bit stray);
    for (int i = 0; i < table_address.size(); i++) begin
      logic [31:0] data;
      data = table_data[i];
      if (deep_base >= 0 && table_address[i] == 16'd6) data[26:16] = 11'(deep_base);
      if (stray && table_address[i] == TABLE_SEAL) table_write(bank, 16'(DELAY_DEPTH), '0);
      table_write(bank, table_address[i], data);
    end
  endtask

  task automatic expect_load(input logic error, input int cost, input string what);
    @(negedge clk);
    if (delay_table.load_error !== error)
      fail($sformatf("%s: load_error %0b", what, delay_table.load_error));
    if (cost >= 0 && delay_table.plan_cost != 32'(cost)) begin
      fail($sformatf("%s: plan_cost %0d, expected %0d", what, delay_table.plan_cost, cost));
    end
    $display("%s: load_error %0b deepest %0d", what, delay_table.load_error, delay_table.plan_cost);
  endtask

  // ---------------------------------------------------------------------------
  // Window memory stub: in-order responses after a random latency
  // ---------------------------------------------------------------------------
  typedef struct {
    int          beam;
    int          subband;
    int          trial;
    logic [31:0] first;
    int          beats;
    logic [7:0]  tag;
    longint      due;
    int          unit;
  } request_t;

  request_t pending                [$];
  longint   cycle = 0;
  int       beat_index = 0;
  int       requests_seen = 0;
  int       request_unit = 0;
  int       last_request_beam = -1;
  int       response_beam;

  always @(posedge clk) cycle <= cycle + 1;

  // The throughput scenario models the DRAM path: 200 ns latency, few stalls
  bit throughput = 1'b0;

  always @(negedge clk) begin
    window_read.req_ready = !reset && ($urandom_range(99) >= (throughput ? 10 : 25));
  end

  always @(posedge clk) begin
    if (!reset && window_read.req_valid && window_read.req_ready) begin
      request_t request;
      request.beam = int'(window_read.req_beam);
      request.subband = int'(window_read.req_subband);
      request.trial = int'(window_read.req_trial);
      request.first = window_read.req_first_seq;
      request.beats = int'(window_read.req_beats);
      request.tag = window_read.req_tag;
      request.due = cycle +
          (throughput ? longint'(80 + $urandom_range(20)) : longint'($urandom_range(80, 20)));
      if (request.subband == 0 || request.beam != last_request_beam) request_unit++;
      request.unit      = request_unit;
      last_request_beam = request.beam;
      if (request.first[3:0] != 4'd0) fail("window start not aligned to a beat");
      if (request.beats < 1 || request.beats > 4) fail("window beat count");
      pending.push_back(request);
      requests_seen++;
    end
  end

  always @(negedge clk) begin
    window_read.rsp_valid   = 1'b0;
    window_read.rsp_last    = 1'b0;
    window_read.rsp_invalid = 1'b0;
    window_read.rsp_tag     = '0;
    window_read.rsp_data    = '0;
    if (!reset && pending.size() != 0 && responds()) begin
      logic [31:0] seq;
      seq = pending[0].first + 32'(16 * beat_index);
      response_beam = pending[0].beam;
      window_read.rsp_valid = 1'b1;
      window_read.rsp_last = beat_index == pending[0].beats - 1;
      window_read.rsp_tag = pending[0].tag;
      window_read.rsp_invalid =
          bad_beats.exists(ring_key(pending[0].beam, pending[0].subband, pending[0].trial, seq));
      for (int j = 0; j < 16; j++) begin
        window_read.rsp_data[16*j+:16] =
            ring_sample(pending[0].beam, pending[0].subband, pending[0].trial, seq + 32'(j));
      end
    end
  end

  always @(posedge clk) begin
    if (!reset && window_read.rsp_valid && window_read.rsp_invalid) begin
      invalid_beats_sent[response_beam]++;
    end
    if (!reset && window_read.rsp_valid) begin
      if (window_read.rsp_last) begin
        beat_index <= 0;
        void'(pending.pop_front());
      end else begin
        beat_index <= beat_index + 1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Invalid responses of two beams back to back
  // ---------------------------------------------------------------------------
  // The responses of the newest trial group are held until a group of another
  // beam is requested behind it. Both then stream without a gap or latency,
  // and a burst of rejected table writes at the start keeps the count port
  // busy, so that increments of the first beam still wait when those of the
  // next arrive.
  localparam int CROSSING_HOLD_LIMIT = 3000;
  localparam int CROSSING_REJECTS = 24;

  bit crossing_beams = 1'b0;
  bit crossing_stream = 1'b0;
  int crossing_hold = 0;
  int crossings = 0;
  int rejects_sent = 0;
  int invalid_beats_sent[NUM_BEAMS];
  int counted[COUNTERS][NUM_BEAMS];
  event crossing_started;

  function automatic bit responds();
    if (crossing_beams) return respond_crossing();
    return pending[0].due <= cycle && (throughput || $urandom_range(7) != 0);
  endfunction

  function automatic bit respond_crossing();
    bit two_beams;
    two_beams = 1'b0;
    foreach (pending[index]) two_beams |= pending[index].beam != pending[0].beam;
    if (two_beams && !crossing_stream) begin
      crossing_stream = 1'b1;
      crossings++;
      ->crossing_started;
    end
    if (crossing_stream) return 1'b1;
    if (pending[0].due > cycle) return 1'b0;
    crossing_hold = (pending[0].unit == pending[$].unit) ? crossing_hold + 1 : 0;
    return pending[0].unit != pending[$].unit || crossing_hold > CROSSING_HOLD_LIMIT;
  endfunction

  always @(posedge clk) begin
    if (pending.size() == 0) crossing_stream = 1'b0;
  end

  initial begin
    forever begin
      @crossing_started;
      for (int write = 0; write < CROSSING_REJECTS; write++) begin
        @(negedge clk);
        delay_table.write_valid   = 1'b1;
        delay_table.write_bank    = delay_table.active_bank;
        delay_table.write_address = 16'h0000;
        delay_table.write_data    = '0;
        rejects_sent++;
      end
      @(negedge clk);
      delay_table.write_valid = 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // Double-bit error placed in the window cache after the window arrives
  // ---------------------------------------------------------------------------
  bit ecc_placed = 1'b0;

  always @(negedge clk) begin
    if (ecc_enable && scenario == "ecc" && !ecc_placed && !reset) begin
      for (int q = 0; q < 3; q++) begin
        if (dut.u_issue.slot_started[q] && int'(dut.u_issue.slot_token[q].beam) == ecc_beam
            && dut.u_issue.slot_token[q].block == ecc_block
            && int'(dut.u_issue.slot_group[q]) == ecc_group
            && dut.u_issue.slot_arrived[q][ecc_subband]) begin
          // Bank 31 at half 0 holds window position 31, which every trial reads.
          // It is granule 15 of cache RAM 1.
          dut.u_sum.g_cache[1].u_ram.storage[{2'(q), SUBBAND_W'(ecc_subband)}][22*15+2] ^= 1'b1;
          dut.u_sum.g_cache[1].u_ram.storage[{2'(q), SUBBAND_W'(ecc_subband)}][22*15+7] ^= 1'b1;
          ecc_placed = 1'b1;
          $display("double-bit error placed in cache slot %0d subband %0d", q, ecc_subband);
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Double-bit error placed in an accumulator word between two of its adds
  // ---------------------------------------------------------------------------
  // When subband 3 starts, the row of trial 3 was last written five operations
  // earlier and is read again three operations later.
  localparam int ACCUMULATOR_TRIAL = 3;

  always @(negedge clk) begin
    if (ecc_enable && scenario == "accumulator_ecc" && !ecc_placed && !reset
        && dut.u_sum.operate && dut.u_sum.subband == SUBBAND_W'(3) && dut.u_sum.trial == '0
        && int'(dut.u_sum.slot_token[dut.u_sum.slot].beam) == ecc_beam
        && dut.u_sum.slot_token[dut.u_sum.slot].block == ecc_block
        && int'(dut.u_sum.slot_group[dut.u_sum.slot]) == ecc_group) begin
      if (dut.u_sum.buffer) begin
        dut.u_sum.u_accumulators.g_buffer[1].u_ram.storage[ACCUMULATOR_TRIAL][2] ^= 1'b1;
        dut.u_sum.u_accumulators.g_buffer[1].u_ram.storage[ACCUMULATOR_TRIAL][7] ^= 1'b1;
      end else begin
        dut.u_sum.u_accumulators.g_buffer[0].u_ram.storage[ACCUMULATOR_TRIAL][2] ^= 1'b1;
        dut.u_sum.u_accumulators.g_buffer[0].u_ram.storage[ACCUMULATOR_TRIAL][7] ^= 1'b1;
      end
      ecc_placed = 1'b1;
      $display("double-bit error placed in accumulator buffer %0d", dut.u_sum.buffer);
    end
  end

  // ---------------------------------------------------------------------------
  // Single-bit errors in every word of the second accumulator buffer
  // ---------------------------------------------------------------------------
  // The second buffer stays idle until the second group starts, so the scrub
  // reaches its eight words first.
  bit accumulator_scrub_placed = 1'b0;
  int accumulator_scrub_reports = 0;

  always @(negedge clk) begin
    if (scenario == "accumulator_scrub" && !accumulator_scrub_placed && !reset && cleared) begin
      for (int word = 0; word < TRIALS_PER_GROUP; word++) begin
        dut.u_sum.u_accumulators.g_buffer[1].u_ram.storage[word][32*word+5] ^= 1'b1;
      end
      accumulator_scrub_placed = 1'b1;
      $display("single-bit errors placed in accumulator buffer 1");
    end
  end

  always @(posedge clk) begin
    if (!reset && accumulator_scrub_placed) accumulator_scrub_reports += int'(dut.corrected_sum);
  end

  // ---------------------------------------------------------------------------
  // Single-bit errors in the unused cache slot 3 of all four cache RAMs
  // ---------------------------------------------------------------------------
  // Each RAM first gets its own coded word, so that a write-back that takes the
  // half of the other RAM shows in the restored word
  localparam int CACHE_SCRUB_WORD = 3 * NUM_SUBBANDS;
  localparam int CACHE_SAMPLE_W = $bits(coarse_sample_t);
  localparam int CACHE_PIECE_W = pmt_secded_pkg::code_width(CACHE_SAMPLE_W);
  localparam int CACHE_PIECES = LANES2 / 2;

  bit                                    cache_scrub_placed = 1'b0;
  int                                    cache_scrub_reports = 0;
  int                                    cache_scrub_left;
  logic [CACHE_PIECES*CACHE_PIECE_W-1:0] cache_scrub_word          [4];

  for (genvar ram = 0; ram < 4; ram++) begin : g_cache_scrub
    for (genvar piece = 0; piece < CACHE_PIECES; piece++) begin : g_piece
      pmt_secded_enc #(
          .DATA_W(CACHE_SAMPLE_W)
      ) u_encoder (
          .data    (CACHE_SAMPLE_W'(32'h9e37 * (CACHE_PIECES * ram + piece + 1))),
          .codeword(cache_scrub_word[ram][CACHE_PIECE_W*piece+:CACHE_PIECE_W])
      );
    end

    always @(negedge clk) begin
      if (scenario == "cache_scrub" && !cache_scrub_placed && !reset && cleared) begin
        dut.u_sum.g_cache[ram].u_ram.storage[CACHE_SCRUB_WORD] = cache_scrub_word[ram];
        dut.u_sum.g_cache[ram].u_ram.storage[CACHE_SCRUB_WORD][22*(4*ram+1)+3] ^= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (!reset && cache_scrub_placed) cache_scrub_reports += int'(dut.corrected_sum);
    if (scenario == "cache_scrub" && !cache_scrub_placed && !reset && cleared) begin
      cache_scrub_placed <= 1'b1;
      $display("single-bit errors placed in the four cache RAMs");
    end
  end

  assign cache_scrub_left =
      int'(dut.u_sum.g_cache[0].u_ram.storage[CACHE_SCRUB_WORD] != cache_scrub_word[0])
      + int'(dut.u_sum.g_cache[1].u_ram.storage[CACHE_SCRUB_WORD] != cache_scrub_word[1])
      + int'(dut.u_sum.g_cache[2].u_ram.storage[CACHE_SCRUB_WORD] != cache_scrub_word[2])
      + int'(dut.u_sum.g_cache[3].u_ram.storage[CACHE_SCRUB_WORD] != cache_scrub_word[3]);

  // ---------------------------------------------------------------------------
  // Stuck bit in the unused cache slot 3 of RAM 0
  // ---------------------------------------------------------------------------
  // The word of RAM 1 beside the stuck one has a single-bit error, so that the
  // step writes both RAMs. A step writes each RAM back at most once, so the
  // scrub must restore RAM 1, go past the stuck word and restore the
  // single-bit error of the next address.
  bit cache_stuck_placed = 1'b0;

  always @(negedge clk) begin
    if (scenario == "cache_stuck" && !reset && cleared) begin
      dut.u_sum.g_cache[0].u_ram.storage[CACHE_SCRUB_WORD][22+3] = 1'b1;
      if (!cache_stuck_placed) begin
        dut.u_sum.g_cache[1].u_ram.storage[CACHE_SCRUB_WORD] = cache_scrub_word[1];
        dut.u_sum.g_cache[1].u_ram.storage[CACHE_SCRUB_WORD][22*5+3] ^= 1'b1;
        dut.u_sum.g_cache[0].u_ram.storage[CACHE_SCRUB_WORD+1] = cache_scrub_word[0];
        dut.u_sum.g_cache[0].u_ram.storage[CACHE_SCRUB_WORD+1][22+3] ^= 1'b1;
        cache_stuck_placed = 1'b1;
        $display("stuck bit placed in cache RAM 0, single-bit errors beside it and behind it");
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Fine sample and done checks
  // ---------------------------------------------------------------------------
  int     received = 0;
  int     done_received = 0;
  int     invalid_groups = 0;
  int     double_errors = 0;
  int     rejects = 0;
  int     repairs = 0;
  int     log_events         [int];
  longint busy_cycles = 0;
  longint block_end_cycle    [$];
  bit     checking = 1'b1;
  int     raw_samples = 0;
  int     done_base = 0;

  always @(negedge clk) begin
    fine.ready = !reset && (throughput || $urandom_range(99) >= 10);
    done_out.ready = !reset && ($urandom_range(99) >= 30);
    log.ready = !reset && ($urandom_range(99) >= 50);
    scrub.tick = !reset &&
        ($urandom_range(99) <
         (scenario inside {"accumulator_scrub", "cache_scrub", "cache_stuck"} ? 50 : 2));
  end

  // Ports close from the second cycle of reset (Interface Specification, section 2)
  bit reset_before = 1'b0;

  always @(posedge clk) begin
    if (busy) busy_cycles++;
    if (reset && reset_before && (token_in.ready || fine.valid || done_out.valid || window_read.req_valid)) begin
      fail("port active during reset");
    end
    reset_before <= reset;
    if (!reset && fine.valid && fine.ready) raw_samples++;
    if (!reset && fine.valid && fine.ready && fine.last) block_end_cycle.push_back(cycle);
    if (!reset && fine.valid && fine.ready && checking) begin
      logic [26:0] value;
      value = fine.value;
      if (received >= expected_value.size()) fail("more fine samples than expected");
      if (int'(fine.beam) != expected_beam[received] || fine.block != expected_block[received]
          || int'(fine.trial) != expected_trial[received]
          || int'(fine.sample) != expected_sample[received] || value != expected_value[received]
          || fine.first != (expected_trial[received] == 0 && expected_sample[received] == 0)
          || fine.last != (expected_trial[received] == NUM_FINE_TRIALS - 1
                           && expected_sample[received] == 31)) begin
        $display(
            "fine %0d: seen beam %0d block %x trial %0d sample %0d value %x first %0b last %0b",
            received, fine.beam, fine.block, fine.trial, fine.sample, value, fine.first, fine.last);
        $display("  expected beam %0d block %x trial %0d sample %0d value %x",
                 expected_beam[received], expected_block[received], expected_trial[received],
                 expected_sample[received], expected_value[received]);
        errors++;
        if (errors > 4) fail("fine sample mismatch");
      end
      received <= received + 1;
    end
    if (!reset && done_out.valid && done_out.ready && checking) begin
      if (int'(done_out.token.beam) != token_beam[done_base+done_received]
          || done_out.token.block != token_block[done_base+done_received]) begin
        fail($sformatf("done token %0d out of order", done_received));
      end
      done_received <= done_received + 1;
    end
    if (!reset && count.valid) begin
      if (int'(count.counter) < COUNTERS) counted[count.counter][count.beam]++;
      if (count.counter == COUNTER_ID_W'(COUNT_INVALID_UNITS)) invalid_groups++;
      if (count.counter == COUNTER_ID_W'(COUNT_ECC_UNCORRECTABLE)) double_errors++;
      if (count.counter == COUNTER_ID_W'(COUNT_TABLE_REJECTS)) rejects++;
      if (count.counter == COUNTER_ID_W'(COUNT_TABLE_REPAIRS)) repairs++;
    end
    if (!reset && log.valid && log.ready) begin
      log_events[int'(log.event_entry.code)]++;
    end
  end

  // ---------------------------------------------------------------------------
  // Token driver
  // ---------------------------------------------------------------------------
  int tokens_sent = 0;

  task automatic send_tokens(input int first, input int last);
    for (int i = first; i < last; i++) begin
      @(negedge clk);
      token_in.valid             = 1'b1;
      token_in.token.beam        = beam_t'(token_beam[i]);
      token_in.token.block       = token_block[i];
      token_in.token.bank        = 1'(token_bank[i]);
      token_in.token.epoch_start = 1'(token_epoch[i]);
      @(posedge clk);
      while (!token_in.ready) @(posedge clk);
      tokens_sent++;
      @(negedge clk);
      token_in.valid = 1'b0;
      if (!throughput) repeat ($urandom_range(100)) @(negedge clk);
    end
  endtask

  task automatic wait_outputs(input int samples, input int tokens);
    int timeout = 0;
    while ((received < samples || done_received < tokens) && timeout < WATCHDOG) begin
      @(posedge clk);
      timeout++;
    end
    if (timeout >= WATCHDOG) begin
      fail($sformatf(
           "watchdog: %0d of %0d fine samples, %0d of %0d done",
           received,
           expected_value.size(),
           done_received,
           tokens_sent
           ));
    end
  endtask

  // Every beam has its own count of blocks, invalid groups and invalid reads
  task automatic check_beam_counts();
    int tokens_of[NUM_BEAMS];
    int total;
    foreach (tokens_of[beam]) tokens_of[beam] = 0;
    foreach (token_beam[index]) tokens_of[token_beam[index]]++;
    total = 0;
    for (int beam = 0; beam < NUM_BEAMS; beam++) begin
      $display("beam %0d: %0d invalid reads (%0d sent), %0d invalid groups, %0d blocks", beam,
               counted[COUNT_INVALID_READS][beam], invalid_beats_sent[beam],
               counted[COUNT_INVALID_UNITS][beam], counted[COUNT_BLOCKS][beam]);
      if (counted[COUNT_INVALID_READS][beam] != invalid_beats_sent[beam] ||
          counted[COUNT_INVALID_UNITS][beam] != NUM_GROUPS * tokens_of[beam] ||
          counted[COUNT_BLOCKS][beam] != tokens_of[beam]) begin
        errors++;
      end
      total += counted[COUNT_TABLE_REJECTS][beam];
    end
    $display("%0d crossings, %0d rejected writes, %0d counted", crossings, rejects_sent, total);
    if (total != rejects_sent || counted[COUNT_TABLE_REJECTS][0] != total) errors++;
    if (crossings < 6) fail($sformatf("only %0d crossings between beams", crossings));
    if (errors != 0) fail("counts per beam");
  endtask

  // ---------------------------------------------------------------------------
  // Scenarios
  // ---------------------------------------------------------------------------
  longint start_cycle;

  initial begin
    window_read.rsp_valid = 1'b0;
    window_read.req_ready = 1'b0;
    reset = 1'b1;
    if (!$value$plusargs("dir=%s", directory)) directory = ".";
    if (!$value$plusargs("scenario=%s", scenario)) scenario = "basic";
    throughput = scenario == "throughput";
    crossing_beams = scenario == "invalid_beams";
    read_inputs();

    cfg_memory                  = '0;
    cfg_memory.max_delay_blocks = 8'(max_delay);
    token_in.valid              = 1'b0;
    token_in.token              = '0;
    delay_table.write_valid     = 1'b0;
    delay_table.write_bank      = 1'b0;
    delay_table.write_address   = '0;
    delay_table.write_data      = '0;
    delay_table.active_bank     = 1'b1;
    reset                       = 1'b1;
    repeat (10) @(negedge clk);
    reset = 1'b0;
    while (!token_in.ready) @(negedge clk);

    if (scenario == "tables") begin
      delay_table.active_bank = 1'b0;
      table_write(1'b0, TABLE_START, '0);
      expect_load(1'b1, 0, "start into the active bank");
      delay_table.active_bank = 1'b1;
      load_table(1'b0, 32 * max_delay - 14, 1'b0);
      expect_load(1'b1, 32 * max_delay + 1, "window one sample beyond the maximum delay");
      load_table(1'b0, -1, 1'b1);
      expect_load(1'b1, deepest, "word outside the map");
    end

    load_table(1'b0, -1, 1'b0);
    expect_load(1'b0, deepest, "table load");
    delay_table.active_bank = 1'b0;
    start_cycle = cycle;

    if (table_corrupt_entry >= 0) begin
      dut.u_table.u_first.g_copy[0].u_copy.u_ram.storage[table_corrupt_entry][4] ^= 1'b1;
      dut.u_table.u_first.g_copy[0].u_copy.u_ram.storage[table_corrupt_entry][30] ^= 1'b1;
      if (table_corrupt_copies > 1) begin
        dut.u_table.u_first.g_copy[1].u_copy.u_ram.storage[table_corrupt_entry][8] ^= 1'b1;
        dut.u_table.u_first.g_copy[1].u_copy.u_ram.storage[table_corrupt_entry][17] ^= 1'b1;
      end
      $display("double-bit error placed in %0d copies of delay entry %0d", table_corrupt_copies,
               table_corrupt_entry);
    end

    if (scenario == "reset") begin
      // Reset in mid-traffic, with a token offered in the first cycle after it
      checking = 1'b0;
      send_tokens(0, reset_after);
      while (raw_samples < 3000) @(negedge clk);
      reset = 1'b1;
      pending.delete();
      beat_index = 0;
      repeat (5) @(negedge clk);
      token_in.valid             = 1'b1;
      token_in.token.beam        = beam_t'(token_beam[reset_after]);
      token_in.token.block       = token_block[reset_after];
      token_in.token.bank        = 1'(token_bank[reset_after]);
      token_in.token.epoch_start = 1'(token_epoch[reset_after]);
      reset                      = 1'b0;
      received                   = 0;
      done_received              = 0;
      done_base                  = reset_after;
      tokens_sent                = reset_after;
      checking                   = 1'b1;
      @(posedge clk);
      if (token_in.ready) fail("token accepted in the first cycle after reset");
      while (!token_in.ready) @(posedge clk);
      tokens_sent++;
      @(negedge clk);
      token_in.valid = 1'b0;
      wait_outputs(32 * NUM_FINE_TRIALS, 1);
      delay_table.active_bank = 1'b1;
      load_table(1'b0, -1, 1'b0);
      expect_load(1'b0, deepest, "table load after reset");
      delay_table.active_bank = 1'b0;
      send_tokens(reload_after, token_beam.size());
    end else if (scenario == "tables") begin
      fork
        send_tokens(0, token_beam.size());
        begin
          while (tokens_sent < 2) @(negedge clk);
          delay_table.active_bank = 1'b1;
          @(negedge clk);
          if (!delay_table.bank_busy) fail("bank 0 in use but not busy");
          table_write(1'b0, TABLE_START, '0);
          expect_load(1'b1, -1, "start into a bank in use");
        end
      join
    end else begin
      send_tokens(0, token_beam.size());
    end
    wait_outputs(expected_value.size(), tokens_sent - done_base);
    repeat (200) @(negedge clk);

    if (scenario == "tables") begin
      if (delay_table.bank_busy) fail("bank still busy after the last fine sample");
      if (rejects != 2) fail($sformatf("%0d rejects counted, expected 2", rejects));
      if (!log_events.exists(5)) fail("no missing-table event logged");
    end
    if (scenario == "invalid_beams") check_beam_counts();
    if (scenario != "reset" && invalid_groups != expected_invalid) begin
      fail($sformatf("%0d invalid groups counted, expected %0d", invalid_groups, expected_invalid));
    end
    if (scenario == "cache_scrub" && (cache_scrub_reports != 4 || cache_scrub_left != 0)) begin
      fail($sformatf(
           "%0d cache scrub corrections counted, expected 4, %0d words not restored",
           cache_scrub_reports,
           cache_scrub_left
           ));
    end
    if (scenario == "cache_stuck"
        && (dut.u_sum.g_cache[1].u_ram.storage[CACHE_SCRUB_WORD] != cache_scrub_word[1]
            || dut.u_sum.g_cache[0].u_ram.storage[CACHE_SCRUB_WORD+1] != cache_scrub_word[0])) begin
      fail("single-bit error beside or behind the stuck word not restored");
    end
    if (scenario == "accumulator_scrub" && accumulator_scrub_reports != TRIALS_PER_GROUP) begin
      fail($sformatf(
           "%0d accumulator scrub corrections counted, expected %0d",
           accumulator_scrub_reports,
           TRIALS_PER_GROUP
           ));
    end
    if ((scenario == "ecc" || scenario == "accumulator_ecc")
        && (!ecc_placed || double_errors == 0 || !log_events.exists(
            4
        ))) begin
      fail("double-bit error not placed or not reported");
    end
    if (scenario == "table_ecc") begin
      // Repaired at the first read, so the later blocks read a clean word
      if (repairs != 1 || !log_events.exists(7)) fail($sformatf("%0d repairs counted", repairs));
      if (dut.u_table.u_first.g_copy[0].u_copy.u_ram.storage[table_corrupt_entry]
          != dut.u_table.u_first.g_copy[1].u_copy.u_ram.storage[table_corrupt_entry]) begin
        fail("delay word not rewritten from the second copy");
      end
    end
    if (scenario == "table_ecc_both") begin
      if (double_errors == 0 || !log_events.exists(4)) fail("double-bit error not reported");
      if (repairs != 0) fail("word repaired although both copies are bad");
    end
    if (scenario != "ecc" && scenario != "accumulator_ecc" && scenario != "table_ecc_both"
        && double_errors != 0) begin
      fail("double-bit error reported without a fault");
    end
    if (!cleared) fail("sweep flag low after the run");
    if (errors != 0) fail($sformatf("%0d mismatches", errors));
    $display("%0d fine samples and %0d done tokens checked, %0d requests, %0d invalid groups",
             received, done_received, requests_seen, invalid_groups);
    $display("lanes busy %0d of %0d cycles", busy_cycles, cycle - start_cycle);
    for (int i = 1; i < block_end_cycle.size(); i++) begin
      $display("block %0d finished %0d cycles after the previous one (%0d busy cycles per block)",
               i, block_end_cycle[i] - block_end_cycle[i-1], NUM_SUBBANDS * NUM_FINE_TRIALS);
    end
    $display("TEST PASSED");
    $finish;
  end

  initial begin
    #(4 * WATCHDOG * 4);
    fail("global watchdog");
  end

endmodule
