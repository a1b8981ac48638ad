// =============================================================================
// tb_box.sv : pmt_box against the boxcar reference model vectors
// =============================================================================

module tb_box;
  import pmt_pkg::*;

  localparam int WATCHDOG_CYCLES = 2_000_000;

  logic        clk = 1'b0;
  logic        reset;
  cfg_search_t cfg_search [2];

  always #1 clk = ~clk;

  pmt_fine_if fine ();
  pmt_box_if box ();
  pmt_count_if count ();
  pmt_log_if log ();
  pmt_scrub_if scrub ();

  logic cleared;

  pmt_box dut (
      .clk       (clk),
      .reset     (reset),
      .cfg_search(cfg_search),
      .fine      (fine),
      .box       (box),
      .count     (count),
      .log       (log),
      .scrub     (scrub),
      .cleared   (cleared)
  );

  // ---------------------------------------------------------------------------
  // Options and files
  // ---------------------------------------------------------------------------
  string directory;
  bit    full_rate;
  bit    scrubbing;
  bit    log_held = 1'b0;
  bit    output_held = 1'b0;

  // Scrub steps at random while traffic runs
  always @(posedge clk) scrub.tick <= scrubbing && $urandom_range(7) == 0;
  int errors = 0;
  int sent = 0;
  int received = 0;
  int first_cycle = -1;
  int last_cycle = 0;
  int cycle = 0;

  always @(posedge clk) cycle <= cycle + 1;

  task automatic fail(input string reason);
    $display("TEST FAILED: %s", reason);
    $fatal(1);
  endtask

  task automatic load_config();
    int handle;
    int values [9];
    handle = $fopen({directory, "/cfg.txt"}, "r");
    if (handle == 0) fail("no cfg.txt");
    for (int b = 0; b < 2; b++) begin
      if ($fscanf(
              handle,
              "%d %d %d %d %d %d %d %d %d",
              values[0],
              values[1],
              values[2],
              values[3],
              values[4],
              values[5],
              values[6],
              values[7],
              values[8]
          ) != 9) begin
        fail("bad cfg.txt");
      end
      cfg_search[b] = '0;
      cfg_search[b].detect.candidate_threshold = snr_t'(values[0]);
      cfg_search[b].detect.trigger_threshold = snr_t'(values[1]);
      cfg_search[b].detect.min_valid_fraction = 8'(values[2]);
      cfg_search[b].detect.baseline_shift = 4'(values[3]);
      cfg_search[b].detect.cluster_trial_gap = 16'(values[4]);
      cfg_search[b].detect.cluster_time_gap = 8'(values[5]);
      cfg_search[b].detect.mean_reset = 16'(values[6]);
      cfg_search[b].detect.variance_reset = 16'(values[7]);
      cfg_search[b].detect.hold_limit = 2'(values[8]);
    end
    $fclose(handle);
  endtask

  // ---------------------------------------------------------------------------
  // Expected results, counters and log entries
  // ---------------------------------------------------------------------------
  typedef struct {
    bit         marker;
    int         beam;
    int         block;
    int         trial;
    int sample;
    int         snr_valid;
    int         width_index;
    int         snr;
    int         fraction;
    int         first;
    int         last;
  } expect_t;

  expect_t expected         [$];
  int      expected_counts  [int];
  int      seen_counts      [int];
  int      expected_logs    [$];
  int      seen_logs        [$];
  int      result_total = 0;

  task automatic load_expected();
    int    handle;
    string line;
    string kind;
    expect_t e;
    int a, b, c;
    handle = $fopen({directory, "/expect.txt"}, "r");
    if (handle == 0) fail("no expect.txt");
    while ($fgets(
        line, handle
    )) begin
      void'($sscanf(line, "%s", kind));
      if (kind == "E") begin
        e.marker = 0;
        if ($sscanf(
                line,
                "E %d %d %d %d %d %d %d %d %d %d",
                e.beam,
                e.block,
                e.trial,
                e.sample,
                e.snr_valid,
                e.width_index,
                e.snr,
                e.fraction,
                e.first,
                e.last
            ) != 10) begin
          fail({"bad expect line ", line});
        end
        expected.push_back(e);
        result_total++;
      end else if (kind == "R") begin
        e = '{marker: 1, default: 0};
        expected.push_back(e);
      end else if (kind == "C") begin
        void'($sscanf(line, "C %d %d %d", a, b, c));
        expected_counts[a*256+b] = c;
      end else if (kind == "L") begin
        void'($sscanf(line, "L %d %d %d", a, b, c));
        expected_logs.push_back(a);
        expected_logs.push_back(b);
        expected_logs.push_back(c);
      end
    end
    $fclose(handle);
  endtask

  // ---------------------------------------------------------------------------
  // Result monitor with random backpressure
  // ---------------------------------------------------------------------------
  bit checking_counts = 1'b1;

  always @(posedge clk) begin
    if (!reset && box.valid && box.ready) begin
      expect_t e;
      if (expected.size() == 0 || expected[0].marker) fail("unexpected result");
      e = expected.pop_front();
      if (box.beam != beam_t'(e.beam) || box.block != block_t'(e.block) ||
          box.trial != fine_trial_t'(e.trial) || box.sample != sample_index_t'(e.sample) ||
          box.first != e.first[0] || box.last != e.last[0] ||
          box.snr_valid != e.snr_valid[0] || box.width_index != width_index_t'(e.width_index) ||
          box.snr != snr_t'(e.snr) || box.valid_fraction != 8'(e.fraction)) begin
        errors++;
        if (errors < 20) begin
          $display(
              "mismatch beam %0d block %0d trial %0d sample %0d: got valid %0d width %0d snr %0d fraction %0d, expected valid %0d width %0d snr %0d fraction %0d",
              e.beam, e.block, e.trial, e.sample, box.snr_valid, box.width_index, box.snr,
              box.valid_fraction, e.snr_valid, e.width_index, $signed(16'(e.snr)), e.fraction);
        end
      end
      received++;
      last_cycle = cycle;
    end
  end

  // ---------------------------------------------------------------------------
  // Log hold: the unit must stop just before a given trial
  // ---------------------------------------------------------------------------
  // With the log port held, results of the trial must not appear, and once the
  // results stop the last one must be sample 31 of the trial before it.
  bit hold_expected = 1'b0;
  int hold_beam;
  int hold_block;
  int hold_trial;
  int last_beam = -1;
  int last_block = -1;
  int last_trial = -1;
  int last_sample = -1;
  int quiet_cycles = 0;

  localparam int HOLD_QUIET_CYCLES = 400;

  always @(posedge clk) begin
    if (!reset && box.valid && box.ready) begin
      if (hold_expected && log_held && int'(box.beam) == hold_beam &&
          int'(box.block) == hold_block && int'(box.trial) >= hold_trial) begin
        fail($sformatf("trial %0d taken with three log entries queued", int'(box.trial)));
      end
      last_beam = int'(box.beam);
      last_block = int'(box.block);
      last_trial = int'(box.trial);
      last_sample = int'(box.sample);
      quiet_cycles = 0;
    end else begin
      quiet_cycles++;
    end
    if (hold_expected && log_held && quiet_cycles >= HOLD_QUIET_CYCLES &&
        last_beam == hold_beam && last_block == hold_block) begin
      if (last_beam != hold_beam || last_block != hold_block || last_trial != hold_trial - 1 ||
          last_sample != BLOCK_SPECTRA - 1) begin
        fail($sformatf(
             "held after beam %0d block %0d trial %0d sample %0d",
             last_beam,
             last_block,
             last_trial,
             last_sample
             ));
      end
      hold_expected = 1'b0;
      log_held = 1'b0;
    end
  end

  always @(posedge clk) begin
    box.ready <= !output_held && (full_rate ? 1'b1 : ($urandom_range(7) != 0));
    log.ready <= !log_held && (full_rate || $urandom_range(3) != 0);
  end

  always @(posedge clk) begin
    if (!reset && count.valid) begin
      int key;
      key = int'(count.counter) * 256 + int'(count.beam);
      if (seen_counts.exists(key)) seen_counts[key]++;
      else seen_counts[key] = 1;
    end
    if (!reset && log.valid && log.ready) begin
      if (log.event_entry.unit != UNIT_BOX) errors++;
      seen_logs.push_back(int'(log.event_entry.code));
      seen_logs.push_back(int'(log.event_entry.beam));
      seen_logs.push_back(int'(log.event_entry.info));
    end
  end

  // ---------------------------------------------------------------------------
  // Driver
  // ---------------------------------------------------------------------------
  int   expected_markers_skipped = 0;
  logic fired;

  always @(posedge clk) fired <= fine.valid && fine.ready;

  task automatic drive_sample(input string line);
    int f[11];
    fine_sample_t value;
    if ($sscanf(
            line,
            "S %d %d %d %d %d %d %d %d %d %d %d",
            f[0],
            f[1],
            f[2],
            f[3],
            f[4],
            f[5],
            f[6],
            f[7],
            f[8],
            f[9],
            f[10]
        ) != 11) begin
      fail({"bad stimulus line ", line});
    end
    while (!full_rate && $urandom_range(
        9
    ) == 0) begin
      fine.valid <= 1'b0;
      @(negedge clk);
    end
    value.sum = 15'(f[6]);
    value.count = 11'(f[7]);
    value.invalid = f[8][0];
    fine.valid <= 1'b1;
    fine.beam <= beam_t'(f[0]);
    fine.block <= block_t'(f[1]);
    fine.bank <= f[2][0];
    fine.epoch_start <= f[3][0];
    fine.trial <= fine_trial_t'(f[4]);
    fine.sample <= sample_index_t'(f[5]);
    fine.value <= value;
    fine.first <= f[9][0];
    fine.last <= f[10][0];
    do @(negedge clk); while (!fired);
    if (first_cycle < 0) first_cycle = cycle;
    sent++;
  endtask

  task automatic wait_drained();
    fine.valid <= 1'b0;
    while (received + expected_markers_skipped < sent) @(negedge clk);
    repeat (20) @(negedge clk);
  endtask

  task automatic inject(input string line);
    string which;
    int beam, trial, newest, word, bits, address, half;
    wait_drained();
    if (line.substr(2, 2) == "H") begin
      void'($sscanf(line, "D H %d %d %d %d %d", beam, trial, newest, word, bits));
      half = newest ? int'(dut.beam_newer[beam]) : 1 - int'(dut.beam_newer[beam]);
      address = (((beam * NUM_FINE_TRIALS) + trial) * 2 + half) * 8 + word;
      dut.u_history.u_history_ram.u_ram.storage[address][7] ^= 1'b1;
      if (bits > 1) dut.u_history.u_history_ram.u_ram.storage[address][40] ^= 1'b1;
    end else begin
      void'($sscanf(line, "D T %d %d %d", beam, trial, bits));
      address = beam * NUM_FINE_TRIALS + trial;
      dut.u_history.u_statistics_ram.u_ram.storage[address][2] ^= 1'b1;
      if (bits > 1) dut.u_history.u_statistics_ram.u_ram.storage[address][21] ^= 1'b1;
    end
  endtask

  // Flips two bits of a trial copy word before sample 0 of the trial is driven. The
  // prefetch has written the copy by then, and the streams have read only its first pair.
  task automatic inject_copy(input string line);
    int half, word, address;
    void'($sscanf(line, "C %d %d", half, word));
    address = int'(dut.u_history.ready_copy) * 16 + half * 8 + word;
    dut.u_history.u_copy_ram.u_ram.storage[address][7] ^= 1'b1;
    dut.u_history.u_copy_ram.u_ram.storage[address][40] ^= 1'b1;
  endtask

  // Holds the box port until the results in flight have reached the result queue, then
  // flips two bits of the next word to be read. By the rule for a double-bit error in
  // the queue, that result leaves with no valid box. The results ahead of it sit in the
  // output and skid registers and in the port stage.
  task automatic inject_queue();
    int address, ahead;
    fine.valid <= 1'b0;
    output_held = 1'b1;
    repeat (60) @(negedge clk);
    if (dut.u_output.unread == '0) fail("no result waits in the queue");
    address = int'(dut.u_output.read_pointer);
    ahead   = int'(dut.u_output.output_valid) + int'(dut.u_output.skid_valid) +
        int'(dut.u_output.u_port.out_valid) + int'(dut.u_output.u_port.spare_valid);
    dut.u_output.u_outcome_ram.u_ram.storage[address][3] ^= 1'b1;
    dut.u_output.u_outcome_ram.u_ram.storage[address][20] ^= 1'b1;
    if (expected[ahead].snr_valid == 0)
      fail("result queue error placed on a result with no valid box");
    $display("result queue error on beam %0d block %0d trial %0d sample %0d", expected[ahead].beam,
             expected[ahead].block, expected[ahead].trial, expected[ahead].sample);
    expected[ahead].snr_valid = 0;
    expected[ahead].width_index = 0;
    expected[ahead].snr = 0;
    expected[ahead].fraction = 0;
    output_held = 1'b0;
  endtask

  task automatic reset_in_traffic(input int cycles);
    // Results still in flight are lost; the model restarts after the marker
    fine.valid <= 1'b0;
    reset <= 1'b1;
    repeat (cycles) @(negedge clk);
    while (expected.size() > 0 && !expected[0].marker) begin
      void'(expected.pop_front());
      expected_markers_skipped++;
    end
    if (expected.size() > 0) void'(expected.pop_front());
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
    fine.valid = 1'b0;
    reset = 1'b1;
    repeat (4) @(negedge clk);
    reset <= 1'b0;
    // The RAM clear after reset holds the input, so the rate is measured after it
    @(negedge clk);
    while (!cleared) @(negedge clk);
    handle = $fopen({directory, "/stim.txt"}, "r");
    if (handle == 0) fail("no stim.txt");
    while ($fgets(
        line, handle
    )) begin
      if (line.substr(0, 0) == "S") begin
        drive_sample(line);
      end else if (line.substr(0, 0) == "D") begin
        inject(line);
      end else if (line.substr(0, 0) == "C") begin
        inject_copy(line);
      end else if (line.substr(0, 0) == "Q") begin
        inject_queue();
      end else if (line.substr(0, 0) == "R") begin
        int cycles;
        void'($sscanf(line, "R %d", cycles));
        reset_in_traffic(cycles);
      end else if (line.substr(0, 0) == "P") begin
        int held;
        void'($sscanf(line, "P %d", held));
        if (hold_expected) fail("no hold with three log entries queued");
        log_held = held != 0;
      end else if (line.substr(0, 0) == "W") begin
        void'($sscanf(line, "W %d %d %d", hold_beam, hold_block, hold_trial));
        hold_expected = 1'b1;
      end
    end
    fine.valid <= 1'b0;
    while (expected.size() > 0) @(posedge clk);
    repeat (50) @(posedge clk);
    if (expected_counts.size() > 0 || expected_logs.size() > 0) begin
      foreach (expected_counts[key]) begin
        if (!seen_counts.exists(key) || seen_counts[key] != expected_counts[key]) begin
          $display("counter %0d beam %0d: got %0d, expected %0d", key / 256, key % 256,
                   seen_counts.exists(key) ? seen_counts[key] : 0, expected_counts[key]);
          errors++;
        end
      end
      foreach (seen_counts[key]) begin
        if (!expected_counts.exists(key)) begin
          $display("counter %0d beam %0d: unexpected %0d", key / 256, key % 256, seen_counts[key]);
          errors++;
        end
      end
      if (seen_logs != expected_logs) begin
        $display("log entries differ: got %p, expected %p", seen_logs, expected_logs);
        errors++;
      end
    end
    if (full_rate) begin
      $display("%0d results in %0d cycles", received, last_cycle - first_cycle);
      if (real'(last_cycle - first_cycle) > 1.02 * real'(received) + 100.0) begin
        fail("below one result per cycle");
      end
    end
    if (errors != 0) fail($sformatf("%0d errors", errors));
    $display("TEST PASSED: %0d results", received);
    $finish;
  end

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    fail($sformatf("watchdog: %0d of %0d results", received, result_total));
  end

endmodule
