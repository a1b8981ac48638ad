// =============================================================================
// pmt_tb_scoreboard.svh : host ring records against the reference model
// =============================================================================

class pmt_tb_scoreboard;
  record_t                expected         [NUM_BEAMS] [$];
  int unsigned            expected_total;
  int unsigned            received         [NUM_BEAMS];
  int unsigned            received_total;
  int unsigned            matched;
  int unsigned            mismatches;
  int unsigned            extras;
  int unsigned            order_errors;
  int unsigned            bad_beams;

  logic            [31:0] last_peak        [NUM_BEAMS];
  bit                     have_last        [NUM_BEAMS];

  // Cycle of the latest record, for the end-of-run quiet check
  longint unsigned        last_record_time;

  // With drops allowed, an expected record may be missing from the ring. The
  // next record of its beam then carries the count of those missing since
  // the previous record of the beam (Interface Specification, host ring).
  bit                     allow_drops;

  // After a fatal error only the records that peak before required_before
  // must arrive; the others may be missing
  bit                     has_required;
  logic            [31:0] required_before;
  int unsigned            allowed_missing;
  int unsigned            dropped          [NUM_BEAMS];
  int unsigned            flagged_drops;

  // ---------------------------------------------------------------------------
  // Expected records file
  // ---------------------------------------------------------------------------
  function int unsigned load(string path);
    int              fd;
    string           line;
    logic    [255:0] value;
    record_t         record;

    foreach (expected[beam]) begin
      expected[beam].delete();
      received[beam]  = 0;
      dropped[beam]   = 0;
      have_last[beam] = 1'b0;
    end
    flagged_drops  = 0;
    expected_total = 0;
    received_total = 0;
    matched        = 0;
    mismatches     = 0;
    extras         = 0;
    order_errors   = 0;
    fd             = $fopen(path, "r");
    if (fd == 0) begin
      pmt_tb_log::error("scoreboard", $sformatf("cannot open %s", path));
      return 0;
    end
    while ($fgets(
        line, fd
    ) != 0) begin
      if ($sscanf(line, "%h", value) != 1) begin
        pmt_tb_log::error("scoreboard", $sformatf("bad line in %s: %s", path, line));
        continue;
      end
      record = record_t'(value);
      if (int'(record.beam) >= NUM_BEAMS) begin
        pmt_tb_log::error("scoreboard", $sformatf(
                          "expected record of beam %0d in %s", record.beam, path));
        continue;
      end
      expected[record.beam].push_back(record);
      expected_total++;
    end
    $fclose(fd);
    return expected_total;
  endfunction

  // ---------------------------------------------------------------------------
  // Record text
  // ---------------------------------------------------------------------------
  static function string describe(record_t record);
    return $sformatf(
        {
          "beam %0d peak_seq 0x%08h start_seq 0x%08h end_seq 0x%08h peak_trial %0d ",
          "trials %0d..%0d snr 0x%04h width %0d valid %0d flags 0x%02h coincidence %0d ",
          "drops %0d members %0d record_sequence %0d"
        },
        record.beam,
        record.peak_seq,
        record.start_seq,
        record.end_seq,
        record.peak_trial,
        record.trial_first,
        record.trial_last,
        record.snr,
        record.width_index,
        record.min_valid_fraction,
        record.flags,
        record.coincidence_count,
        record.drop_count,
        record.member_count,
        record.record_sequence
    );
  endfunction

  static function string differences(record_t seen, record_t want);
    string text = "";
    if (seen.peak_seq !== want.peak_seq) text = {text, " peak_seq"};
    if (seen.start_seq !== want.start_seq) text = {text, " start_seq"};
    if (seen.end_seq !== want.end_seq) text = {text, " end_seq"};
    if (seen.peak_trial !== want.peak_trial) text = {text, " peak_trial"};
    if (seen.trial_first !== want.trial_first) text = {text, " trial_first"};
    if (seen.trial_last !== want.trial_last) text = {text, " trial_last"};
    if (seen.snr !== want.snr) text = {text, " snr"};
    if (seen.beam !== want.beam) text = {text, " beam"};
    if (seen.width_index !== want.width_index) text = {text, " width_index"};
    if (seen.min_valid_fraction !== want.min_valid_fraction) text = {text, " min_valid_fraction"};
    if (seen.flags !== want.flags) text = {text, " flags"};
    if (seen.coincidence_count !== want.coincidence_count) text = {text, " coincidence_count"};
    if (seen.drop_count !== want.drop_count) text = {text, " drop_count"};
    if (seen.member_count !== want.member_count) text = {text, " member_count"};
    if (seen.record_sequence !== want.record_sequence) text = {text, " record_sequence"};
    return text;
  endfunction

  // ---------------------------------------------------------------------------
  // One record read from the host ring
  // ---------------------------------------------------------------------------
  function void check(record_t record, int unsigned entry);
    int unsigned beam = int'(record.beam);
    record_t     want;

    received_total++;
    last_record_time = $time;
    if (beam >= NUM_BEAMS) begin
      bad_beams++;
      pmt_tb_log::error("scoreboard", $sformatf(
                        "ring entry %0d has beam %0d: %s", entry, beam, describe(record)));
      return;
    end
    received[beam]++;

    // Time order per beam
    if (have_last[beam] && $signed(record.peak_seq - last_peak[beam]) < 0) begin
      order_errors++;
      pmt_tb_log::error("scoreboard", $sformatf(
                        "beam %0d record %0d peaks at 0x%08h, before the previous record at 0x%08h",
                        beam,
                        received[beam],
                        record.peak_seq,
                        last_peak[beam]
                        ));
    end
    have_last[beam] = 1'b1;
    last_peak[beam] = record.peak_seq;

    // Bit-for-bit against the model, per beam in order
    if (expected[beam].size() == 0) begin
      extras++;
      pmt_tb_log::error("scoreboard", $sformatf(
                        "unexpected record %0d of beam %0d (ring entry %0d): %s",
                        received[beam],
                        beam,
                        entry,
                        describe(
                            record
                        )
                        ));
      return;
    end
    want = expected[beam].pop_front();
    if (allow_drops) begin
      int unsigned skipped = 0;
      while (want.record_sequence !== record.record_sequence && expected[beam].size() > 0) begin
        want = expected[beam].pop_front();
        skipped++;
      end
      dropped[beam] += skipped;
      want.drop_count = skipped > 16'hFFFF ? 16'hFFFF : 16'(skipped);
      want.flags[5]   = skipped != 0;
      if (skipped != 0) flagged_drops++;
    end
    if (record !== want) begin
      mismatches++;
      pmt_tb_log::error("scoreboard", $sformatf(
                        "beam %0d record %0d (ring entry %0d) differs in%s\n  seen     %s\n  expected %s",
                        beam,
                        received[beam],
                        entry,
                        differences(
                            record, want
                        ),
                        describe(
                            record
                        ),
                        describe(
                            want
                        )
                        ));
    end else begin
      matched++;
    end
  endfunction

  function int unsigned outstanding();
    int unsigned count = 0;
    foreach (expected[beam]) count += expected[beam].size();
    return count;
  endfunction

  // ---------------------------------------------------------------------------
  // End of a phase
  // ---------------------------------------------------------------------------
  // With prefix set, records still expected are allowed, because a reset cut
  // the run; otherwise each is reported as missing.
  function void finish(string phase, bit prefix);
    foreach (expected[beam]) begin
      if (allow_drops) begin
        dropped[beam] += expected[beam].size();
        expected[beam].delete();
      end
      if (!prefix) begin
        foreach (expected[beam][index]) begin
          if (has_required && $signed(expected[beam][index].peak_seq - required_before) >= 0) begin
            allowed_missing++;
            continue;
          end
          pmt_tb_log::error("scoreboard", $sformatf(
                            "%s: missing record %0d of beam %0d: %s",
                            phase,
                            received[beam] + index + 1,
                            beam,
                            describe(
                                expected[beam][index]
                            )
                            ));
        end
      end
    end
    if (has_required) begin
      $display("scoreboard %s: %0d records that peak from 0x%08h on were not required", phase,
               allowed_missing, required_before);
    end
    $display(
        "scoreboard %s: %0d expected, %0d received, %0d matched, %0d mismatched, %0d extra, %0d out of order, %0d still expected%s",
        phase, expected_total, received_total, matched, mismatches, extras, order_errors,
        outstanding(), prefix ? " (allowed after the reset)" : "");
    foreach (received[beam]) begin
      $display("scoreboard %s: beam %0d received %0d%s", phase, beam, received[beam],
               allow_drops ? $sformatf(", %0d dropped", dropped[beam]) : "");
    end
  endfunction
endclass
