// =============================================================================
// tb_sb1.sv : pmt_sb1 against the stage-1 plan model
// =============================================================================

module tb_sb1;
  import pmt_pkg::*;
  import pmt_sb_pkg::*;

  localparam int WATCHDOG = 2_000_000;
  localparam int SPECTRUM_W = 8 * NUM_CHANNELS;

  logic clk = 1'b0;
  logic reset;
  logic cleared;

  always #1 clk = ~clk;

  pmt_token_if token_in ();
  pmt_token_if done_out ();
  pmt_tile_read_if tile_read ();
  pmt_series_write_if series_write ();
  pmt_table_if plan_table ();
  pmt_count_if count ();
  pmt_log_if log ();
  pmt_scrub_if scrub ();

  pmt_sb1 dut (
      .clk         (clk),
      .reset       (reset),
      .token       (token_in),
      .tile_read   (tile_read),
      .series_write(series_write),
      .done        (done_out),
      .plan_table  (plan_table),
      .count       (count),
      .log         (log),
      .scrub       (scrub),
      .cleared     (cleared)
  );

  // ---------------------------------------------------------------------------
  // Test inputs
  // ---------------------------------------------------------------------------
  string                  directory;
  string                  scenario;
  logic  [SPECTRUM_W-1:0] spectra         [string];
  bit                     invalid_reads   [string];
  int                     token_beam      [$];
  logic  [          26:0] token_block     [$];
  int                     token_bank      [$];
  int                     token_epoch     [$];
  logic  [          15:0] plan_address    [$];
  logic  [          31:0] plan_data       [$];
  int                     expected_beam   [$];
  logic  [          26:0] expected_block  [$];
  int                     expected_subband[$];
  int                     expected_trial  [$];
  int                     expected_beat   [$];
  logic  [         255:0] expected_data   [$];
  int                     plan_cost;
  int                     corrupt_address;
  int                     corrupt_copies;
  int                     tile_ecc_token;
  int                     tile_ecc_tile;
  int                     reset_after;
  int                     reload_after;
  int                     errors = 0;

  function automatic string spectrum_key(input int beam, input logic [31:0] seq);
    return $sformatf("%0d_%08x", beam, seq);
  endfunction

  task automatic fail(input string reason);
    $display("TEST FAILED: %s", reason);
    $fatal(1, reason);
  endtask

  task automatic read_inputs();
    int                     file;
    int                     beam;
    int                     bank;
    int                     epoch;
    int                     subband;
    int                     trial;
    int                     beat;
    int                     tile;
    int                     beats;
    int                     tokens;
    logic  [          31:0] seq;
    logic  [          26:0] block;
    logic  [          15:0] address;
    logic  [          31:0] data;
    logic  [         255:0] wide;
    logic  [SPECTRUM_W-1:0] spectrum;
    string                  key;
    string                  value;

    file = $fopen({directory, "/plan.txt"}, "r");
    if (file == 0) fail("plan.txt missing");
    while ($fscanf(
        file, "%h %h", address, data
    ) == 2) begin
      plan_address.push_back(address);
      plan_data.push_back(data);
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
    end
    $fclose(file);

    file = $fopen({directory, "/data.txt"}, "r");
    while ($fscanf(
        file, "%d %h %h", beam, seq, spectrum
    ) == 3) begin
      spectra[spectrum_key(beam, seq)] = spectrum;
    end
    $fclose(file);

    file = $fopen({directory, "/invalid.txt"}, "r");
    while ($fscanf(
        file, "%d %h %d", beam, seq, tile
    ) == 3) begin
      invalid_reads[$sformatf("%s_%0d", spectrum_key(beam, seq), tile)] = 1'b1;
    end
    $fclose(file);

    file = $fopen({directory, "/expected.txt"}, "r");
    while ($fscanf(
        file, "%d %h %d %d %d %h", beam, block, subband, trial, beat, wide
    ) == 6) begin
      expected_beam.push_back(beam);
      expected_block.push_back(block);
      expected_subband.push_back(subband);
      expected_trial.push_back(trial);
      expected_beat.push_back(beat);
      expected_data.push_back(wide);
    end
    $fclose(file);

    corrupt_address = -1;
    corrupt_copies  = 0;
    tile_ecc_token  = -1;
    tile_ecc_tile   = 0;
    reset_after     = 0;
    reload_after    = 0;
    file            = $fopen({directory, "/meta.txt"}, "r");
    void'($fscanf(file, "%d %d %d", plan_cost, beats, tokens));
    while ($fscanf(
        file, "%s %s", key, value
    ) == 2) begin
      if (key == "corrupt") corrupt_address = value.atohex();
      if (key == "corrupt_copies") corrupt_copies = value.atoi();
      if (key == "reset_after") reset_after = value.atoi();
      if (key == "reload_after") reload_after = value.atoi();
      if (key == "tile_ecc_token") tile_ecc_token = value.atoi();
      if (key == "tile_ecc_tile") tile_ecc_tile = value.atoi();
    end
    $fclose(file);
    $display("inputs: %0d plan words, %0d tokens, %0d beats", plan_address.size(),
             token_beam.size(), expected_data.size());
  endtask

  // ---------------------------------------------------------------------------
  // Table loading
  // ---------------------------------------------------------------------------
  task automatic table_write(input logic bank, input logic [15:0] address, input logic [31:0] data);
    @(negedge clk);
    plan_table.write_valid   = 1'b1;
    plan_table.write_bank    = bank;
    plan_table.write_address = address;
    plan_table.write_data    = data;
    @(negedge clk);
    plan_table.write_valid = 1'b0;
  endtask

  // Writes the plan with optional changes: rows forced, one subband header left out
  task automatic load_plan(input logic bank, input int force_rows, input int skip_subband,
                           input int tile_history);
    for (int i = 0; i < plan_address.size(); i++) begin
      logic [31:0] data;
      data = plan_data[i];
      if (skip_subband >= 0 && plan_address[i] == 16'h40 + 16'(skip_subband)) continue;
      if (force_rows > 0 && plan_address[i] >= 16'h80 && plan_address[i] < 16'hFFF0) begin
        data[26:23] = 4'(force_rows);
      end
      if (tile_history >= 0 && plan_address[i] == 16'h0) data[7:0] = 8'(tile_history);
      table_write(bank, plan_address[i], data);
    end
  endtask

  task automatic expect_load(input logic error, input int cost, input string what);
    @(negedge clk);
    if (plan_table.load_error !== error)
      fail($sformatf("%s: load_error %0b", what, plan_table.load_error));
    if (cost >= 0 && plan_table.plan_cost != 32'(cost)) begin
      fail($sformatf("%s: plan_cost %0d, expected %0d", what, plan_table.plan_cost, cost));
    end
    $display("%s: load_error %0b cost %0d", what, plan_table.load_error, plan_table.plan_cost);
  endtask

  // ---------------------------------------------------------------------------
  // Tile memory stub: in-order responses after a random latency
  // ---------------------------------------------------------------------------
  typedef struct {
    int          beam;
    logic [31:0] seq;
    int          tile;
    longint      due;
    int          unit;
  } request_t;

  request_t pending            [$];
  longint   cycle = 0;
  int       beat_index = 0;
  int       stall_percent = 30;
  int       request_unit = 0;
  request_t last_request;
  int       response_beam;

  always @(posedge clk) cycle <= cycle + 1;

  always @(negedge clk) begin
    tile_read.req_ready = !reset && (streaming || $urandom_range(99) >= stall_percent);
  end

  always @(posedge clk) begin
    if (!reset && tile_read.req_valid && tile_read.req_ready) begin
      request_t request;
      request.beam = int'(tile_read.req_beam);
      request.seq  = tile_read.req_seq;
      request.tile = int'(tile_read.req_tile);
      request.due  = cycle + longint'($urandom_range(40, 8));
      if (request.beam != last_request.beam || request.tile != last_request.tile ||
          request.seq != last_request.seq + 32'd1) begin
        request_unit++;
      end
      request.unit = request_unit;
      last_request = request;
      pending.push_back(request);
    end
  end

  always @(negedge clk) begin
    tile_read.rsp_valid   = 1'b0;
    tile_read.rsp_last    = 1'b0;
    tile_read.rsp_invalid = 1'b0;
    tile_read.rsp_data    = '0;
    if (!reset && pending.size() != 0 && pending[0].due <= cycle && responds()) begin
      string                  key;
      logic  [SPECTRUM_W-1:0] spectrum;
      key                   = spectrum_key(pending[0].beam, pending[0].seq);
      spectrum              = spectra.exists(key) ? spectra[key] : {NUM_CHANNELS{8'h80}};
      response_beam         = pending[0].beam;
      tile_read.rsp_valid   = 1'b1;
      tile_read.rsp_last    = beat_index == 3;
      tile_read.rsp_invalid = invalid_reads.exists($sformatf("%s_%0d", key, pending[0].tile));
      tile_read.rsp_data    = spectrum[1024*pending[0].tile+256*beat_index+:256];
    end
  end

  always @(posedge clk) begin
    if (!reset && tile_read.rsp_valid && tile_read.rsp_invalid) begin
      invalid_beats_sent[response_beam]++;
    end
    if (!reset && tile_read.rsp_valid) begin
      if (beat_index == 3) begin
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
  // The responses of the newest tile are held until a tile of another beam is
  // requested behind it. Both then stream without a gap, and a burst of
  // rejected table writes at the start keeps the count port busy, so that
  // increments of the first beam still wait when those of the next arrive.
  localparam int CROSSING_HOLD_LIMIT = 6000;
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
    if (streaming) return 1'b1;
    return crossing_beams ? respond_crossing() : $urandom_range(9) != 0;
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
    crossing_hold = (pending[0].unit == pending[$].unit) ? crossing_hold + 1 : 0;
    return crossing_stream || pending[0].unit != pending[$].unit ||
        crossing_hold > CROSSING_HOLD_LIMIT;
  endfunction

  always @(posedge clk) begin
    if (pending.size() == 0) crossing_stream = 1'b0;
  end

  initial begin
    forever begin
      @crossing_started;
      for (int write = 0; write < CROSSING_REJECTS; write++) begin
        @(negedge clk);
        plan_table.write_valid   = 1'b1;
        plan_table.write_bank    = plan_table.active_bank;
        plan_table.write_address = 16'h0080;
        plan_table.write_data    = '0;
        rejects_sent++;
      end
      @(negedge clk);
      plan_table.write_valid = 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // Invalid responses without a gap beside table writes
  // ---------------------------------------------------------------------------
  // Every request is taken at once and every beat answered back to back, all
  // invalid, while plan words are written outside a load as often as the
  // register block can pass them on (one write in three cycles), so that two
  // counters count for the whole stretch.
  localparam int STREAM_WRITE_PERIOD = 3;

  bit streaming = 1'b0;
  bit stream_writes = 1'b0;
  int stream_writes_sent = 0;
  int stream_run = 0;
  int stream_run_longest = 0;

  initial begin
    forever begin
      @(negedge clk);
      if (stream_writes) begin
        plan_table.write_valid   = 1'b1;
        plan_table.write_bank    = !plan_table.active_bank;
        plan_table.write_address = 16'h0080;
        plan_table.write_data    = '0;
        stream_writes_sent++;
        @(negedge clk);
        plan_table.write_valid = 1'b0;
        repeat (STREAM_WRITE_PERIOD - 2) @(negedge clk);
      end
    end
  end

  always @(posedge clk) begin
    if (!reset && tile_read.rsp_valid && tile_read.rsp_invalid) begin
      stream_run <= stream_run + 1;
      if (stream_run + 1 > stream_run_longest) stream_run_longest <= stream_run + 1;
    end else begin
      stream_run <= 0;
    end
  end

  task automatic check_stream_counts();
    int load_errors = counted[COUNT_LOAD_ERRORS][0];
    $display("longest run of invalid beats %0d, %0d table writes outside a load, %0d counted",
             stream_run_longest, stream_writes_sent, load_errors);
    for (int beam = 0; beam < NUM_BEAMS; beam++) begin
      $display("beam %0d: %0d invalid reads (%0d sent)", beam, counted[COUNT_INVALID_READS][beam],
               invalid_beats_sent[beam]);
      if (counted[COUNT_INVALID_READS][beam] != invalid_beats_sent[beam]) errors++;
    end
    if (load_errors != stream_writes_sent) errors++;
    if (stream_run_longest < 4 * 32 * TILES) fail("invalid beats never streamed for a block");
    if (errors != 0) fail("counts of the stream");
  endtask

  // ---------------------------------------------------------------------------
  // Done tokens of one beam taken back to back
  // ---------------------------------------------------------------------------
  // The done port is held until both blocks of a beam wait in the unit and
  // then takes them in consecutive cycles, beside a rejected table write. When
  // TABLE_REJECTS reaches the count port between the two, the second BLOCKS
  // increment finds the first still waiting. The delay from the write to the
  // count is the unit's own, so the release is moved by one more cycle after
  // the write for every pair and the sweep repeats.
  localparam int RELEASE_OFFSETS = 4;

  bit holding_done = 1'b0;
  bit done_release = 1'b0;
  int blocks_joined = 0;
  bit blocks_waiting_before = 1'b0;

  always @(posedge clk) begin
    int waiting_blocks;
    waiting_blocks = int'(dut.u_events.g_counter[COUNT_BLOCKS].g_runs.head_count);
    if (!reset && waiting_blocks > 1 && !blocks_waiting_before) blocks_joined++;
    blocks_waiting_before <= !reset && waiting_blocks > 1;
  end

  task automatic release_done_pairs();
    int block_beats;
    block_beats = expected_data.size() / token_beam.size();
    for (int pair = 0; pair < token_beam.size() / 2; pair++) begin
      while (received < (2 * pair + 2) * block_beats) @(negedge clk);
      repeat (8) @(negedge clk);
      if (!done_out.valid) fail($sformatf("no done token waiting for pair %0d", pair));

      plan_table.write_valid   = 1'b1;
      plan_table.write_bank    = plan_table.active_bank;
      plan_table.write_address = 16'h0080;
      plan_table.write_data    = '0;
      rejects_sent++;
      fork
        begin
          @(negedge clk);
          plan_table.write_valid = 1'b0;
        end
        begin
          repeat (pair % RELEASE_OFFSETS) @(negedge clk);
          done_release = 1'b1;
          repeat (2) @(negedge clk);
          done_release = 1'b0;
        end
      join
    end
  endtask

  task automatic check_held_blocks();
    int tokens_of[NUM_BEAMS];
    foreach (tokens_of[beam]) tokens_of[beam] = 0;
    foreach (token_beam[index]) tokens_of[token_beam[index]]++;
    for (int beam = 0; beam < NUM_BEAMS; beam++) begin
      $display("beam %0d: %0d blocks counted of %0d", beam, counted[COUNT_BLOCKS][beam],
               tokens_of[beam]);
      if (counted[COUNT_BLOCKS][beam] != tokens_of[beam]) errors++;
    end
    $display("%0d rejected writes, %0d counted, %0d increments joined a waiting run", rejects_sent,
             counted[COUNT_TABLE_REJECTS][0], blocks_joined);
    if (counted[COUNT_TABLE_REJECTS][0] != rejects_sent) errors++;
    if (errors != 0) fail("blocks counted per beam");
    if (blocks_joined == 0) fail("no BLOCKS increment met a waiting one");
  endtask

  // ---------------------------------------------------------------------------
  // Series and done checks
  // ---------------------------------------------------------------------------
  int received = 0;
  int done_received = 0;
  int invalid_units = 0;
  int double_errors = 0;
  int rejects = 0;
  int overruns = 0;
  int repairs = 0;
  int corrections = 0;
  int log_events[int];
  bit checking = 1'b1;
  bit scrub_enable = 1'b1;
  int raw_beats = 0;
  int done_base = 0;

  always @(negedge clk) begin
    series_write.ready = !reset &&
        ($urandom_range(99) >= (scenario == "overrun" ? 99 : (scenario == "queue_ecc" ? 60 : 20)));
    done_out.ready = !reset && (holding_done ? done_release : $urandom_range(99) >= 30);
    log.ready = !reset && ($urandom_range(99) >= 50);
    scrub.tick = !reset && scrub_enable &&
        ($urandom_range(99) < ((scenario == "tile_scrub" || scenario == "work_scrub") ? 50 : 2));
  end

  // Ports close from the second cycle of reset (Interface Specification, section 2)
  bit reset_before = 1'b0;

  always @(posedge clk) begin
    if (reset && reset_before &&
        (token_in.ready || series_write.valid || done_out.valid || tile_read.req_valid)) begin
      fail("port active during reset");
    end
    reset_before <= reset;
    if (!reset && series_write.valid && series_write.ready) raw_beats++;
    if (!reset && series_write.valid && series_write.ready && checking) begin
      if (received >= expected_data.size()) begin
        fail("more series beats than expected");
      end
      if (int'(series_write.beam) != expected_beam[received]
          || series_write.block != expected_block[received]
          || int'(series_write.subband) != expected_subband[received]
          || int'(series_write.trial) != expected_trial[received]
          || series_write.last != (expected_beat[received] == 1)
          || series_write.data != expected_data[received]) begin
        $display("beat %0d: seen beam %0d block %x subband %0d trial %0d last %0b", received,
                 series_write.beam, series_write.block, series_write.subband, series_write.trial,
                 series_write.last);
        $display("  data %x", series_write.data);
        $display("  expected beam %0d block %x subband %0d trial %0d beat %0d",
                 expected_beam[received], expected_block[received], expected_subband[received],
                 expected_trial[received], expected_beat[received]);
        $display("  data %x", expected_data[received]);
        errors++;
        if (errors > 4) fail("series mismatch");
      end
      received <= received + 1;
    end
    if (!reset && done_out.valid && done_out.ready && checking) begin
      if (int'(done_out.token.beam) != token_beam[done_base+done_received]
          || done_out.token.block != token_block[done_base+done_received]
          || int'(done_out.token.bank) != token_bank[done_base+done_received]) begin
        fail($sformatf("done token %0d out of order", done_received));
      end
      done_received <= done_received + 1;
    end
    if (!reset && count.valid) begin
      if (int'(count.counter) < COUNTERS) counted[count.counter][count.beam]++;
      if (count.counter == COUNTER_ID_W'(COUNT_INVALID_UNITS)) invalid_units++;
      if (count.counter == COUNTER_ID_W'(COUNT_ECC_UNCORRECTABLE)) double_errors++;
      if (count.counter == COUNTER_ID_W'(COUNT_TABLE_REJECTS)) rejects++;
      if (count.counter == COUNTER_ID_W'(COUNT_OVERRUNS)) overruns++;
      if (count.counter == COUNTER_ID_W'(COUNT_TABLE_REPAIRS)) repairs++;
      if (count.counter == COUNTER_ID_W'(COUNT_ECC_CORRECTED)) corrections++;
    end
    if (!reset && log.valid && log.ready) begin
      log_events[int'(log.event_entry.code)]++;
    end
    if (!reset && token_in.ready && !cleared) fail("token taken before the RAM sweep ended");
    if (!reset && dut.block_last_row) begin
      $display("block %x of beam %0d: %0d compute cycles for a plan cost of %0d",
               dut.tile_token.block, dut.tile_token.beam, dut.block_cycles, plan_cost);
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
      repeat ($urandom_range(200)) @(negedge clk);
    end
  endtask

  task automatic wait_outputs(input int beats, input int tokens);
    int timeout = 0;
    while ((received < beats || done_received < tokens) && timeout < WATCHDOG) begin
      @(posedge clk);
      timeout++;
    end
    if (timeout >= WATCHDOG) begin
      fail($sformatf(
           "watchdog: %0d of %0d beats, %0d of %0d done",
           received,
           expected_data.size(),
           done_received,
           tokens_sent
           ));
    end
  endtask

  // Every beam has its own count of blocks, invalid tiles and invalid reads
  task automatic check_beam_counts();
    int tokens_of[NUM_BEAMS];
    int total;
    foreach (tokens_of[beam]) tokens_of[beam] = 0;
    foreach (token_beam[index]) tokens_of[token_beam[index]]++;
    total = 0;
    for (int beam = 0; beam < NUM_BEAMS; beam++) begin
      $display("beam %0d: %0d invalid reads (%0d sent), %0d invalid tiles, %0d blocks", beam,
               counted[COUNT_INVALID_READS][beam], invalid_beats_sent[beam],
               counted[COUNT_INVALID_UNITS][beam], counted[COUNT_BLOCKS][beam]);
      if (counted[COUNT_INVALID_READS][beam] != invalid_beats_sent[beam] ||
          counted[COUNT_INVALID_UNITS][beam] != TILES * tokens_of[beam] ||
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
  initial begin
    tile_read.rsp_valid = 1'b0;
    tile_read.req_ready = 1'b0;
    reset = 1'b1;
    if (!$value$plusargs("dir=%s", directory)) directory = ".";
    if (!$value$plusargs("scenario=%s", scenario)) scenario = "basic";
    crossing_beams = scenario == "invalid_beams";
    streaming = scenario == "invalid_stream";
    holding_done = scenario == "done_held";
    read_inputs();

    token_in.valid           = 1'b0;
    token_in.token           = '0;
    plan_table.write_valid   = 1'b0;
    plan_table.write_bank    = 1'b0;
    plan_table.write_address = '0;
    plan_table.write_data    = '0;
    plan_table.active_bank   = 1'b1;
    reset                    = 1'b1;
    repeat (10) @(negedge clk);
    reset = 1'b0;
    while (!token_in.ready) @(negedge clk);

    if (scenario == "tables") begin
      // Writes into the active bank are refused
      plan_table.active_bank = 1'b0;
      table_write(1'b0, TABLE_START, '0);
      expect_load(1'b1, 0, "start into the active bank");
      plan_table.active_bank = 1'b1;
      table_write(1'b0, 16'h0080, 32'h0100_0000);
      expect_load(1'b1, 0, "word without a start");
      load_plan(1'b0, 0, -1, 200);
      expect_load(1'b1, plan_cost, "tile history of 200");
      load_plan(1'b0, 15, -1, -1);
      expect_load(1'b1, -1, "rows forced to 15, over budget");
      if (plan_table.plan_cost <= 32'(PLAN_BUDGET)) fail("forced plan within budget");
      load_plan(1'b0, 0, 3, -1);
      expect_load(1'b1, -1, "subband header 3 left out");
    end

    load_plan(1'b0, 0, -1, -1);
    expect_load(1'b0, plan_cost, "plan load");
    plan_table.active_bank = 1'b0;

    if (corrupt_address >= 0) begin
      dut.u_table.u_entries.g_copy[0].u_copy.u_ram.storage[corrupt_address][3] ^= 1'b1;
      dut.u_table.u_entries.g_copy[0].u_copy.u_ram.storage[corrupt_address][9] ^= 1'b1;
      if (corrupt_copies > 1) begin
        dut.u_table.u_entries.g_copy[1].u_copy.u_ram.storage[corrupt_address][5] ^= 1'b1;
        dut.u_table.u_entries.g_copy[1].u_copy.u_ram.storage[corrupt_address][20] ^= 1'b1;
      end
      $display("double-bit error placed in %0d copies of plan word %x", corrupt_copies,
               corrupt_address);
    end

    if (scenario == "reset") begin
      // Reset in mid-traffic, with a token offered in the first cycle after it
      checking = 1'b0;
      send_tokens(0, reset_after);
      while (raw_beats < 300) @(negedge clk);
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
      wait_outputs(2 * 128 * NUM_SUBBANDS, 1);
      plan_table.active_bank = 1'b1;
      load_plan(1'b0, 0, -1, -1);
      expect_load(1'b0, plan_cost, "plan load after reset");
      plan_table.active_bank = 1'b0;
      send_tokens(reload_after, token_beam.size());
    end else if (scenario == "tables") begin
      fork
        send_tokens(0, token_beam.size());
        begin
          // Bank 0 serves tokens; once it is no longer active it stays locked
          while (tokens_sent < 2) @(negedge clk);
          plan_table.active_bank = 1'b1;
          @(negedge clk);
          if (!plan_table.bank_busy) fail("bank 0 in use but not busy");
          table_write(1'b0, TABLE_START, '0);
          expect_load(1'b1, -1, "start into a bank in use");
        end
      join
    end else if (scenario == "invalid_stream") begin
      stream_writes = 1'b1;
      send_tokens(0, token_beam.size());
      wait_outputs(expected_data.size(), tokens_sent - done_base);
      stream_writes = 1'b0;
    end else if (scenario == "done_held") begin
      fork
        send_tokens(0, token_beam.size());
        release_done_pairs();
      join
    end else begin
      send_tokens(0, token_beam.size());
    end
    wait_outputs(expected_data.size(), tokens_sent - done_base);
    repeat (200) @(negedge clk);

    if (scenario == "tables") begin
      if (plan_table.bank_busy) fail("bank still busy after the last done token");
      if (rejects != 2) fail($sformatf("%0d rejects counted, expected 2", rejects));
      if (!log_events.exists(2)) fail("no reject logged");
      if (!log_events.exists(5)) fail("no missing-table event logged");
    end
    if (scenario == "invalid" && invalid_units == 0) fail("no invalid tile counted");
    if (scenario == "invalid_beams") check_beam_counts();
    if (scenario == "invalid_stream") check_stream_counts();
    if (scenario == "done_held") check_held_blocks();
    if (scenario == "queue_ecc") begin
      if (!queue_ecc_placed) fail("series queue error never placed");
      if (corrections == 0) fail("series queue correction not counted");
    end
    if ((scenario == "overrun") != (overruns != 0) || (scenario == "overrun" && !log_events.exists(
            1
        ))) begin
      fail($sformatf("%0d overruns counted", overruns));
    end
    if (scenario == "ecc") begin
      // Repaired at the first read, so the later blocks read a clean word
      if (repairs != 1 || !log_events.exists(7)) fail($sformatf("%0d repairs counted", repairs));
      if (double_errors != 0) fail("uncorrectable error reported for a repaired word");
      if (dut.u_table.u_entries.g_copy[0].u_copy.u_ram.storage[corrupt_address]
          != dut.u_table.u_entries.g_copy[1].u_copy.u_ram.storage[corrupt_address]) begin
        fail("plan word not rewritten from the second copy");
      end
    end
    if (scenario == "ecc_both") begin
      if (double_errors == 0 || !log_events.exists(4)) fail("double-bit error not reported");
      if (repairs != 0) fail("word repaired although both copies are bad");
    end
    if (scenario == "tile_ecc") begin
      if (!tile_ecc_placed) fail("tile error never placed");
      if (double_errors == 0 || !log_events.exists(4)) fail("tile double-bit error not reported");
    end
    if (scenario == "tile_scrub") begin
      if (!tile_scrub_placed) fail("tile single-bit errors never placed");
      if (tile_scrub_reports != 2 * LANES1) begin
        fail($sformatf(
             "%0d tile scrub corrections counted, expected %0d", tile_scrub_reports, 2 * LANES1));
      end
      if (tile_scrub_left != 0) fail($sformatf("%0d tile words not written back", tile_scrub_left));
    end
    if (scenario == "work_scrub") begin
      if (!work_scrub_placed) fail("work single-bit errors never placed");
      if (work_scrub_reports != 2 * LANES1) begin
        fail($sformatf(
             "%0d work scrub corrections counted, expected %0d", work_scrub_reports, 2 * LANES1));
      end
      if (work_scrub_left != 0) fail($sformatf("%0d work words not written back", work_scrub_left));
    end
    if (scenario != "ecc_both" && scenario != "tile_ecc" && double_errors != 0)
      fail("double-bit error reported without a fault");
    if (errors != 0) fail($sformatf("%0d mismatches", errors));
    if (received != expected_data.size()) fail("beat count");
    $display("%0d beats and %0d done tokens checked, %0d invalid tiles, %0d double-bit reports",
             received, done_received, invalid_units, double_errors);
    $display("TEST PASSED");
    $finish;
  end

  // ---------------------------------------------------------------------------
  // Double-bit error placed in a loaded tile, before its FDMT reads it
  // ---------------------------------------------------------------------------
  bit tile_ecc_placed = 1'b0;

  always @(negedge clk) begin
    if (tile_ecc_token >= 0 && !tile_ecc_placed && !reset) begin
      for (int s = 0; s < 2; s++) begin
        if (dut.u_fetch.slot_loaded[s] && int'(dut.u_fetch.slot_token[s].beam) == token_beam[tile_ecc_token]
            && dut.u_fetch.slot_token[s].block == token_block[tile_ecc_token]
            && int'(dut.u_fetch.slot_tile[s]) == tile_ecc_tile) begin
          // Row 0, beat 0 of bank 3: sequence 32B + 19 of the first subband,
          // channels 0 to 3
          dut.u_lanes.g_bank[3].u_tile_a.u_ram.g_granule[0].u_ram.storage[64*s][4] ^= 1'b1;
          dut.u_lanes.g_bank[3].u_tile_a.u_ram.g_granule[0].u_ram.storage[64*s][20] ^= 1'b1;
          tile_ecc_placed = 1'b1;
          $display("double-bit error placed in tile slot %0d", s);
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Single-bit errors in every tile copy at once, found by the scrub
  // ---------------------------------------------------------------------------
  // Row 13 of slot 0 is never loaded, so only the scrub reads it. Every copy
  // finds its error at about the same time, and each report must count.
  localparam int SCRUB_WORD = 52;
  localparam int SCRUB_GRANULE = 5;
  localparam int SCRUB_BIT = 11;

  bit tile_scrub_placed = 1'b0;
  int tile_scrub_reports = 0;
  int tile_scrub_left;
  int copy_left[2*LANES1];

  for (genvar bank = 0; bank < LANES1; bank++) begin : g_scrub_flip
    always @(negedge clk) begin
      if (scenario == "tile_scrub" && !tile_scrub_placed && !reset && dut.cleared) begin
        dut.u_lanes.g_bank[bank].u_tile_a.u_ram.g_granule[SCRUB_GRANULE].u_ram.storage[SCRUB_WORD][SCRUB_BIT] ^= 1'b1;
        dut.u_lanes.g_bank[bank].u_tile_b.u_ram.g_granule[SCRUB_GRANULE].u_ram.storage[SCRUB_WORD][SCRUB_BIT] ^= 1'b1;
      end
    end

    always_comb begin
      copy_left[2*bank] = int'(dut.u_lanes.g_bank[bank].u_tile_a.u_ram.g_granule[SCRUB_GRANULE].u_ram.storage[SCRUB_WORD] != '0);
      copy_left[2*bank+1] = int'(dut.u_lanes.g_bank[bank].u_tile_b.u_ram.g_granule[SCRUB_GRANULE].u_ram.storage[SCRUB_WORD] != '0);
    end
  end

  always @(posedge clk) begin
    if (!reset && tile_scrub_placed) tile_scrub_reports += int'(dut.corrected_sum);
    if (scenario == "tile_scrub" && !tile_scrub_placed && !reset && dut.cleared) begin
      tile_scrub_placed <= 1'b1;
      $display("single-bit errors placed in %0d tile copies", 2 * LANES1);
    end
  end

  always_comb begin
    tile_scrub_left = 0;
    for (int copy = 0; copy < 2 * LANES1; copy++) tile_scrub_left += copy_left[copy];
  end

  // ---------------------------------------------------------------------------
  // Single-bit errors in every work copy at once, found by the scrub
  // ---------------------------------------------------------------------------
  // The last row of the second region is never written by these plans
  localparam int WORK_WORD = 1023;
  localparam int WORK_PIECE_W = pmt_secded_pkg::code_width(PART_W);

  bit work_scrub_placed = 1'b0;
  int work_scrub_reports = 0;
  int work_scrub_left;
  int work_left[2*LANES1];

  for (genvar lane = 0; lane < LANES1; lane++) begin : g_work_flip
    always @(negedge clk) begin
      if (scenario == "work_scrub" && !work_scrub_placed && !reset && dut.cleared) begin
        dut.u_lanes.u_work.u_ram_a.storage[WORK_WORD][WORK_PIECE_W*lane+lane] ^= 1'b1;
        dut.u_lanes.u_work.g_copy_b[lane].u_ram_b.storage[WORK_WORD][lane] ^= 1'b1;
      end
    end

    always_comb begin
      work_left[2*lane] = int'(dut.u_lanes.u_work.u_ram_a.storage[WORK_WORD][WORK_PIECE_W*lane+:WORK_PIECE_W] != '0);
      work_left[2*lane+1] = int'(dut.u_lanes.u_work.g_copy_b[lane].u_ram_b.storage[WORK_WORD] != '0);
    end
  end

  always @(posedge clk) begin
    if (!reset && work_scrub_placed) work_scrub_reports += int'(dut.corrected_sum);
    if (scenario == "work_scrub" && !work_scrub_placed && !reset && dut.cleared) begin
      work_scrub_placed <= 1'b1;
      $display("single-bit errors placed in %0d work copies", 2 * LANES1);
    end
  end

  always_comb begin
    work_scrub_left = 0;
    for (int copy = 0; copy < 2 * LANES1; copy++) work_scrub_left += work_left[copy];
  end

  // ---------------------------------------------------------------------------
  // Single-bit error in the series queue, in the word fetched next
  // ---------------------------------------------------------------------------
  bit queue_ecc_placed = 1'b0;

  always @(negedge clk) begin
    if (scenario == "queue_ecc" && !queue_ecc_placed && !reset && dut.u_writer.u_beats.stored > 1) begin
      dut.u_writer.u_beats.g_granule[0].u_ram.u_ram.storage[dut.u_writer.u_beats.read_pointer][3] ^= 1'b1;
      queue_ecc_placed = 1'b1;
      $display("single-bit error placed in series queue word %0d",
               dut.u_writer.u_beats.read_pointer);
    end
  end

  initial begin
    #(2 * WATCHDOG * 4);
    fail("global watchdog");
  end

endmodule
