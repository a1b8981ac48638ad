// =============================================================================
// cnd_tb_shared.svh : vectors, monitors and run of the pmt_cnd testbenches
// =============================================================================
// Included in the module body after the interfaces, the pmt_cnd instance dut,
// stimulus_taken and stop_stimulus.

string directory;
bit    full_rate;
bit    scrubbing;

// Scrub steps at random while traffic runs
always @(posedge clk) scrub.tick <= scrubbing && $urandom_range(7) == 0;
int errors = 0;
int blocks_sent = 0;

task automatic fail(input string reason);
  $display("TEST FAILED: %s", reason);
  $fatal(1);
endtask

task automatic check(input bit ok, input string what);
  if (!ok) begin
    errors++;
    if (errors < 20) $display("mismatch: %s", what);
  end
endtask

// ---------------------------------------------------------------------------
// Configuration and expected outputs
// ---------------------------------------------------------------------------
task automatic load_config();
  int handle;
  int v[8];
  handle = $fopen({directory, "/cfg.txt"}, "r");
  if (handle == 0) fail("no cfg.txt");
  for (int b = 0; b < 2; b++) begin
    if ($fscanf(
            handle, "%d %d %d %d %d %d %d %d", v[0], v[1], v[2], v[3], v[4], v[5], v[6], v[7]
        ) != 8) begin
      fail("bad cfg.txt");
    end
    cfg_search[b] = '0;
    cfg_search[b].detect.candidate_threshold = snr_t'(v[0]);
    cfg_search[b].detect.trigger_threshold = snr_t'(v[1]);
    cfg_search[b].detect.min_valid_fraction = 8'(v[2]);
    cfg_search[b].detect.baseline_shift = 4'(v[3]);
    cfg_search[b].detect.cluster_trial_gap = 16'(v[4]);
    cfg_search[b].detect.cluster_time_gap = 8'(v[5]);
    cfg_search[b].detect.mean_reset = 16'(v[6]);
    cfg_search[b].detect.variance_reset = 16'(v[7]);
  end
  $fclose(handle);
endtask

typedef longint unsigned fields_t[$];

// Entries before a marker may be lost in a reset
localparam longint unsigned MARKER = 64'hFFFF_FFFF_FFFF_FFFF;

fields_t expected_records[$];
fields_t expected_offers [$];
fields_t expected_marks  [$];
fields_t expected_done   [$];
int      expected_counts [int];
int      seen_counts     [int];
fields_t expected_logs   [$];

task automatic load_expected();
  int    handle;
  string line;
  string kind;
  int    code;
  handle = $fopen({directory, "/expect.txt"}, "r");
  if (handle == 0) fail("no expect.txt");
  while ($fgets(
      line, handle
  )) begin
    fields_t f;
    longint unsigned v;
    int position;
    int next;
    kind = line.substr(0, 0);
    if (kind == "X") break;
    // Decimal fields after the kind letter
    position = 2;
    while (position < line.len()) begin
      next = position;
      while (next < line.len() && line[next] >= "0" && line[next] <= "9") next++;
      if (next > position) begin
        v = line.substr(position, next - 1).atoi();
        f.push_back(v);
      end
      position = next + 1;
    end
    case (kind)
      "Z": begin
        f = '{MARKER};
        expected_records.push_back(f);
        expected_offers.push_back(f);
        expected_marks.push_back(f);
        expected_done.push_back(f);
      end
      "R": expected_records.push_back(f);
      "O": expected_offers.push_back(f);
      "M": expected_marks.push_back(f);
      "K": expected_done.push_back(f);
      "C": expected_counts[int'(f[0])*256+int'(f[1])] = int'(f[2]);
      "L": expected_logs.push_back(f);
      default: ;
    endcase
  end
  $fclose(handle);
endtask

// ---------------------------------------------------------------------------
// Monitors
// ---------------------------------------------------------------------------
always @(posedge clk) begin
  record.ready      <= full_rate ? 1'b1 : ($urandom_range(3) != 0);
  offer.offer_ready <= full_rate ? 1'b1 : ($urandom_range(3) != 0);
  log.ready         <= full_rate ? 1'b1 : ($urandom_range(1) != 0);
end

always @(posedge clk) begin
  if (!reset && record.valid && record.ready) begin
    fields_t e;
    record_t r;
    r = record.record;
    if (expected_records.size() == 0 || expected_records[0][0] == MARKER) fail("unexpected record");
    e = expected_records.pop_front();
    check(
        r.peak_seq == 32'(e[0]) && r.start_seq == 32'(e[1]) && r.end_seq == 32'(e[2]) &&
            r.peak_trial == 16'(e[3]) && r.trial_first == 16'(e[4]) &&
            r.trial_last == 16'(e[5]) && r.snr == 16'(e[6]) && r.beam == 8'(e[7]) &&
            r.width_index == 8'(e[8]) && r.min_valid_fraction == 8'(e[9]) &&
            r.flags == 8'(e[10]) && r.member_count == 16'(e[11]) &&
            r.record_sequence == 16'(e[12]) && r.drop_count == '0 &&
            r.coincidence_count == '0 && record.chain == 16'(e[13]),
        $sformatf(
        "record got peak %0d start %0d end %0d trial %0d/%0d..%0d snr %0d beam %0d width %0d fraction %0d flags %h members %0d sequence %0d chain %0d, expected %p",
        r.peak_seq,
        r.start_seq,
        r.end_seq,
        r.peak_trial,
        r.trial_first,
        r.trial_last,
        r.snr,
        r.beam,
        r.width_index,
        r.min_valid_fraction,
        r.flags,
        r.member_count,
        r.record_sequence,
        record.chain,
        e
        ));
  end
  if (!reset && offer.offer_valid && offer.offer_ready) begin
    fields_t e;
    if (expected_offers.size() == 0 || expected_offers[0][0] == MARKER) fail("unexpected offer");
    e = expected_offers.pop_front();
    check(
        offer.offer.beam == beam_t'(e[0]) && offer.offer.peak_seq == 32'(e[1]) &&
            offer.offer.peak_trial == fine_trial_t'(e[2]) &&
            offer.offer.width_index == width_index_t'(e[3]) && offer.offer.snr == 16'(e[4]),
        $sformatf("offer %p", e));
  end
  if (!reset && offer.mark_valid) begin
    fields_t e;
    if (expected_marks.size() == 0 || expected_marks[0][0] == MARKER) fail("unexpected mark");
    e = expected_marks.pop_front();
    check(
        offer.mark.beam == beam_t'(e[0]) && offer.mark.seq == 32'(e[1]) &&
            offer.mark.trial == fine_trial_t'(e[2]),
        $sformatf("mark %p", e));
  end
  if (!reset && offer.block_done) begin
    fields_t e;
    if (expected_done.size() == 0 || expected_done[0][0] == MARKER) fail("unexpected block end");
    e = expected_done.pop_front();
    check(offer.done_beam == beam_t'(e[0]) && offer.done_block == block_t'(e[1]), $sformatf(
          "block end %p", e));
  end
  if (!reset && count.valid) begin
    int key;
    key = int'(count.counter) * 256 + int'(count.beam);
    if (seen_counts.exists(key)) seen_counts[key]++;
    else seen_counts[key] = 1;
  end
  if (!reset && log.valid && log.ready) begin
    fields_t e;
    if (expected_logs.size() == 0) fail("unexpected log entry");
    e = expected_logs.pop_front();
    check(
        log.event_entry.unit == UNIT_CND && log.event_entry.code == 8'(e[0]) &&
            log.event_entry.beam == 8'(e[1]) && log.event_entry.info == 32'(e[2]),
        $sformatf(
        "log got code %0d beam %0d info %h, expected %p",
        log.event_entry.code,
        log.event_entry.beam,
        log.event_entry.info,
        e
        ));
  end
end

// ---------------------------------------------------------------------------
// Driver
// ---------------------------------------------------------------------------
logic fired;
int   done_seen = 0;
int   cycle = 0;
int   first_cycle = -1;
int   last_done_cycle = 0;
int   results_sent = 0;
int   records_seen = 0;

always @(posedge clk) begin
  cycle <= cycle + 1;
  fired <= stimulus_taken;
  if (!reset && offer.block_done) begin
    done_seen <= done_seen + 1;
    last_done_cycle <= cycle;
  end
  if (!reset && record.valid && record.ready) records_seen <= records_seen + 1;
end

task automatic inject(input string line);
  int beam, slot, bits, address;
  stop_stimulus();
  while (done_seen < blocks_sent) @(negedge clk);
  repeat (10) @(negedge clk);
  void'($sscanf(line, "D %d %d %d", beam, slot, bits));
  address = beam * OPEN_CLUSTERS + slot;
  dut.u_save.u_table_ram.u_ram.storage[address][9] ^= 1'b1;
  if (bits > 1) dut.u_save.u_table_ram.u_ram.storage[address][77] ^= 1'b1;
endtask

task automatic drop_to_marker(ref fields_t queue[$]);
  while (queue.size() > 0) begin
    fields_t f;
    f = queue.pop_front();
    if (f[0] == MARKER) break;
  end
endtask

task automatic reset_in_traffic(input int cycles);
  stop_stimulus();
  reset <= 1'b1;
  repeat (cycles) @(negedge clk);
  drop_to_marker(expected_records);
  drop_to_marker(expected_offers);
  drop_to_marker(expected_marks);
  drop_to_marker(expected_done);
  blocks_sent = done_seen;
  reset <= 1'b0;
endtask

initial begin
  int    handle;
  string line;
  if (!$value$plusargs("dir=%s", directory)) directory = ".";
  full_rate = $test$plusargs("full_rate");
  scrubbing = $test$plusargs("scrub");
  load_config();
  load_expected();
  stop_stimulus();
  reset = 1'b1;
  repeat (4) @(negedge clk);
  reset <= 1'b0;
  handle = $fopen({directory, "/stim.txt"}, "r");
  if (handle == 0) fail("no stim.txt");
  while ($fgets(
      line, handle
  )) begin
    if (line.substr(0, 0) == "S") drive_result(line);
    else if (line.substr(0, 0) == "D") inject(line);
    else if (line.substr(0, 0) == "R") begin
      int cycles;
      void'($sscanf(line, "R %d", cycles));
      reset_in_traffic(cycles);
    end
  end
  stop_stimulus();
  while (done_seen < blocks_sent || expected_records.size() > 0 ||
           expected_offers.size() > 0 || expected_logs.size() > 0) begin
    @(negedge clk);
  end
  repeat (50) @(negedge clk);
  check(expected_marks.size() == 0 && expected_done.size() == 0, "marks or block ends missing");
  foreach (expected_counts[key]) begin
    check(seen_counts.exists(key) && seen_counts[key] == expected_counts[key], $sformatf(
          "counter %0d beam %0d: got %0d, expected %0d",
          key / 256,
          key % 256,
          seen_counts.exists(
              key
          ) ? seen_counts[key] : 0,
          expected_counts[key]
          ));
  end
  foreach (seen_counts[key]) begin
    check(expected_counts.size() == 0 || expected_counts.exists(key), $sformatf(
          "counter %0d beam %0d: unexpected", key / 256, key % 256));
  end
  if (full_rate) begin
    $display("%0d results, %0d beam-blocks, %0d records in %0d cycles", results_sent, blocks_sent,
             records_seen, last_done_cycle - first_cycle);
    if (last_done_cycle - first_cycle > results_sent + 64 * blocks_sent + records_seen) begin
      fail("clustering slower than one result per cycle plus the block-end budget");
    end
  end
  if (errors != 0) fail($sformatf("%0d errors", errors));
  $display("TEST PASSED: %0d beam-blocks", blocks_sent);
  $finish;
end

initial begin
  repeat (WATCHDOG_CYCLES) @(posedge clk);
  fail($sformatf(
       "watchdog: %0d of %0d beam-blocks ended, %0d records left",
       done_seen,
       blocks_sent,
       expected_records.size()
       ));
end
