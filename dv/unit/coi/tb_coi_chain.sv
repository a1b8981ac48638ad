// =============================================================================
// tb_coi_chain.sv : clustering and coincidence against the chain vectors
// =============================================================================
`timescale 1ns / 1ps

module tb_coi_chain;
  import pmt_pkg::*;

  localparam int WATCHDOG_CYCLES = 2_000_000;
  localparam int SETTLE_CYCLES = 3000;
  localparam int COUNTERS = 12;
  localparam int SAMPLES = 32;
  localparam int CLEAR_CYCLES = 2048;

  logic                        clk = 1'b0;
  logic                        reset;
  cfg_search_t                 cfg_search      [2];
  cfg_output_t                 cfg_output;
  logic        [NUM_BEAMS-1:0] no_beams = '0;
  logic        [NUM_BEAMS-1:0] lost_beams = '0;
  logic                        tvalid;
  logic        [         63:0] tdata;
  logic                        tlast;
  logic        [          1:0] log_dropped;

  always #5 clk = ~clk;

  pmt_box_if box ();
  pmt_record_if record ();
  pmt_offer_if offer ();
  pmt_record_if record_out ();
  pmt_count_if cnd_count ();
  pmt_count_if coi_count ();
  pmt_log_if cnd_log ();
  pmt_log_if coi_log ();
  pmt_scrub_if cnd_scrub ();
  pmt_scrub_if coi_scrub ();

  pmt_cnd u_cnd (
      .clk       (clk),
      .reset     (reset),
      .cfg_search(cfg_search),
      .box       (box),
      .record    (record),
      .offer     (offer),
      .count     (cnd_count),
      .log       (cnd_log),
      .scrub     (cnd_scrub)
  );

  pmt_coi u_coi (
      .clk                  (clk),
      .reset                (reset),
      .cfg_output           (cfg_output),
      .beam_lost            (lost_beams),
      .beam_ahead           (no_beams),
      .record_in            (record),
      .offer                (offer),
      .record_out           (record_out),
      .m_axis_trigger_tvalid(tvalid),
      .m_axis_trigger_tready(1'b1),
      .m_axis_trigger_tdata (tdata),
      .m_axis_trigger_tlast (tlast),
      .count                (coi_count),
      .log                  (coi_log),
      .scrub                (coi_scrub),
      .log_dropped          (log_dropped)
  );

  assign record_out.ready = 1'b1;
  assign cnd_log.ready    = 1'b1;
  assign coi_log.ready    = 1'b1;
  assign cnd_scrub.tick   = 1'b0;
  assign coi_scrub.tick   = 1'b0;

  // ---------------------------------------------------------------------------
  // Host ring FIFO
  // ---------------------------------------------------------------------------
  // Without a stall each record's credit returns in the next cycle. A stalled
  // host keeps the FIFO full, so a record sent without credit is dropped there
  // and its credit returns at once, as pmt_dma does.
  bit host_stalled = 1'b0;
  int host_fifo = 0;

  always @(posedge clk) begin
    if (reset) begin
      record_out.credit <= 2'd0;
      host_fifo = 0;
    end else if (!host_stalled) begin
      record_out.credit <= 2'(record_out.valid) + 2'(host_fifo != 0);
      if (host_fifo != 0) host_fifo--;
    end else if (record_out.valid && host_fifo < RECORD_CREDITS) begin
      record_out.credit <= 2'd0;
      host_fifo++;
    end else begin
      record_out.credit <= 2'(record_out.valid);
    end
  end

  int errors = 0;
  bit spacing = 1'b0;

  task automatic check(input bit ok, input string what);
    if (!ok) begin
      errors++;
      if (errors < 20) $display("mismatch: %s", what);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Expected outputs
  // ---------------------------------------------------------------------------
  typedef logic [255:0] message_t;

  string      directory;
  record_t    expected_records     [NUM_BEAMS] [        $];
  message_t   expected_messages    [        $];
  int         expected_counts      [ COUNTERS] [NUM_BEAMS];
  bit         counted              [ COUNTERS];
  log_event_t expected_logs        [        $];
  int         expected_dropped = 0;
  int         expected_reports = 0;

  task automatic load_expected();
    int                 handle;
    string              line;
    int                 beam;
    int                 id;
    int                 value;
    record_t            record;
    message_t           message;
    logic       [ 63:0] beats       [4];
    logic       [255:0] record_bits;
    log_event_t         entry;
    int                 code;
    logic       [ 31:0] info;

    handle = $fopen({directory, "/expect.txt"}, "r");
    if (handle == 0) $fatal(1, "no expect.txt");
    while ($fgets(
        line, handle
    )) begin
      case (line.substr(
          0, 0
      ))
        "R": begin
          void'($sscanf(line, "R %d %h", beam, record_bits));
          record = record_t'(record_bits);
          expected_records[beam].push_back(record);
        end
        "M": begin
          void'($sscanf(line, "M %h %h %h %h", beats[0], beats[1], beats[2], beats[3]));
          message = {beats[3], beats[2], beats[1], beats[0]};
          expected_messages.push_back(message);
        end
        "C": begin
          void'($sscanf(line, "C %d %d %d", id, beam, value));
          expected_counts[id][beam] = value;
          counted[id] = 1'b1;
        end
        "L": begin
          void'($sscanf(line, "L %d %d %h", code, beam, info));
          entry = '{unit: UNIT_COI, code: 8'(code), beam: 8'(beam), info: info};
          expected_logs.push_back(entry);
        end
        "D": void'($sscanf(line, "D %d", expected_dropped));
        "U": void'($sscanf(line, "U %d", expected_reports));
        default: ;
      endcase
    end
    $fclose(handle);
  endtask

  // ---------------------------------------------------------------------------
  // Monitors
  // ---------------------------------------------------------------------------
  message_t assembling;
  int       beat_index = 0;
  int       messages_seen = 0;
  int       records_seen = 0;
  int       seen_counts       [COUNTERS][NUM_BEAMS];
  int       dropped_seen = 0;
  int       reports_seen = 0;

  always @(posedge clk) begin
    if (!reset) begin
      if (record_out.valid && !spacing) begin
        record_t want;
        beam_t   beam;
        beam = beam_t'(record_out.record.beam);
        records_seen++;
        if (expected_records[beam].size() == 0) begin
          check(0, $sformatf("unexpected record of beam %0d: %h", beam, record_out.record));
        end else begin
          want = expected_records[beam].pop_front();
          check(record_out.record === want, $sformatf(
                "beam %0d record %h, expected %h", beam, record_out.record, want));
        end
      end
      if (tvalid) begin
        assembling[beat_index*64+:64] = tdata;
        check(tlast === (beat_index == 3), "TLAST on the wrong beat");
        if (tlast) begin
          if (expected_messages.size() == 0) begin
            check(0, $sformatf("unexpected message %h", assembling));
          end else begin
            check(assembling === expected_messages[0], $sformatf(
                  "message %h, expected %h", assembling, expected_messages[0]));
            void'(expected_messages.pop_front());
          end
          messages_seen++;
          beat_index <= 0;
        end else begin
          beat_index <= beat_index + 1;
        end
      end
      if (coi_count.valid && int'(coi_count.counter) < COUNTERS) begin
        seen_counts[coi_count.counter][coi_count.beam]++;
      end
      if (coi_log.valid) begin
        if (expected_logs.size() == 0) begin
          check(0, $sformatf("unexpected log entry %p", coi_log.event_entry));
        end else begin
          check(coi_log.event_entry === expected_logs[0], $sformatf(
                "log entry %p, expected %p", coi_log.event_entry, expected_logs[0]));
          void'(expected_logs.pop_front());
        end
      end
      dropped_seen += int'(log_dropped);
      reports_seen += int'(coi_scrub.uncorrectable);
    end
  end

  // ---------------------------------------------------------------------------
  // Box results
  // ---------------------------------------------------------------------------
  // One beam-block: every trial and sample, with the listed events valid
  task automatic send_block(input int beam, input int block, input bit epoch_start,
                            input logic [31:0] events[int]);
    for (int trial = 0; trial < NUM_FINE_TRIALS; trial++) begin
      for (int sample = 0; sample < SAMPLES; sample ++) begin
        int key = trial * SAMPLES + sample;
        @(negedge clk);
        box.valid          = 1'b1;
        box.beam           = beam_t'(beam);
        box.block          = block_t'(block);
        box.bank           = 1'b0;
        box.epoch_start    = epoch_start;
        box.trial          = fine_trial_t'(trial);
        box.sample         = sample_index_t'(sample);
        box.snr_valid      = events.exists(key);
        box.width_index    = events.exists(key) ? width_index_t'(events[key][31:24]) : '0;
        box.snr            = events.exists(key) ? snr_t'(events[key][15:0]) : '0;
        box.valid_fraction = events.exists(key) ? 8'(events[key][23:16]) : '0;
        box.first          = trial == 0 && sample == 0;
        box.last           = trial == NUM_FINE_TRIALS - 1 && sample == SAMPLES - 1;
        while (!box.ready) @(negedge clk);
      end
    end
    @(negedge clk);
    box.valid = 1'b0;
  endtask

  // ---------------------------------------------------------------------------
  // Double-bit errors in pmt_coi
  // ---------------------------------------------------------------------------
  // Placed once the beam-blocks before have left clustering and been judged
  localparam int IDLE_CYCLES = 300;

  task automatic place_error(input string ram, input int word);
    repeat (IDLE_CYCLES) @(negedge clk);
    case (ram)
      "map":   u_coi.u_map.u_ram.u_ram.storage[word] ^= 'b11;
      "chain": u_coi.u_judge.u_chain.u_ram.u_ram.storage[word] ^= 'b11;
      "record": begin
        word = (int'(u_coi.u_decide.hold_write_pointer) +
                $size(u_coi.u_decide.u_hold_ram.u_ram.storage) - 1) %
            $size(u_coi.u_decide.u_hold_ram.u_ram.storage);
        u_coi.u_decide.u_hold_ram.u_ram.storage[word] ^= 'b11;
      end
      default: $fatal(1, $sformatf("unknown RAM %s", ram));
    endcase
  endtask

  // ---------------------------------------------------------------------------
  // Beam-block ends at the shortest spacing
  // ---------------------------------------------------------------------------
  // Only beam 0 sends and the host takes no write, so every decision is forced
  // and the beam-block queue runs at its limit. Each block with an epoch start
  // releases the 16 clusters of the block before it. The blocks after them
  // have an event in every result, so marks hold the map's read port in every
  // cycle of their results, and a rising S/N keeps each peak in the newest
  // block, so they release nothing and end as close together as clustering
  // allows.
  localparam int HEAVY_BLOCKS = 8;
  localparam int LIGHT_BLOCKS = 12;
  localparam int SPACING_FIRST_BLOCK = 4000;
  localparam int SPACING_LEVEL = 8 * 128;
  localparam int SHORTEST_SPACING = NUM_FINE_TRIALS * SAMPLES + 23;
  localparam int DRAIN_LIMIT = 20_000;

  record_t taken_records         [$];
  int      records_taken = 0;
  int      blocks_ended = 0;
  int      since_end = -1;
  int      spacing_min = 0;
  int      group_peak = 0;
  longint  spacing_cycle = 0;
  longint  forced_pop_cycle = -1;
  int      forced_pops = 0;
  int      forced_margin = 0;

  function automatic record_t pass_fields(input record_t record);
    record_t fields = record;
    fields.coincidence_count = '0;
    fields.flags[RECORD_FLAG_VETOED] = 1'b0;
    fields.flags[RECORD_FLAG_TRIGGERED] = 1'b0;
    fields.flags[RECORD_FLAG_COUNT_UNKNOWN] = 1'b0;
    return fields;
  endfunction

  // Every record that clustering releases leaves, in order and unchanged
  always @(posedge clk) begin
    if (!reset && spacing) begin
      if (record.valid && record.ready) begin
        taken_records.push_back(pass_fields(record.record));
        records_taken++;
      end
      if (record_out.valid) begin
        if (taken_records.size() == 0) begin
          check(0, $sformatf("record %h never taken", record_out.record));
        end else begin
          check(pass_fields(record_out.record) === taken_records[0], $sformatf(
                "record %h, expected %h", record_out.record, taken_records[0]));
          void'(taken_records.pop_front());
        end
      end
      if (offer.block_done) begin
        if (since_end >= 0 && (spacing_min == 0 || since_end < spacing_min)) begin
          spacing_min = since_end;
        end
        since_end = 1;
        blocks_ended++;
      end else if (since_end >= 0) begin
        since_end++;
      end
      if (int'(u_coi.u_decide.group_count) > group_peak) begin
        group_peak = int'(u_coi.u_decide.group_count);
      end

      // Margin between a head leaving the queue at its forced level and the
      // next block end taken
      spacing_cycle++;
      if (u_coi.u_decide.group_pop &&
          int'(u_coi.u_decide.group_count) == pmt_coi_pkg::GROUP_DEPTH - 1) begin
        forced_pop_cycle = spacing_cycle;
        forced_pops++;
      end
      if (u_coi.u_decide.done_take && forced_pop_cycle >= 0) begin
        if (forced_margin == 0 || int'(spacing_cycle - forced_pop_cycle) < forced_margin) begin
          forced_margin = int'(spacing_cycle - forced_pop_cycle);
        end
        forced_pop_cycle = -1;
      end
    end
  end

  task automatic run_spacing();
    logic [31:0] events           [int];
    int          drain_cycles = 0;

    host_stalled = 1'b1;
    for (int block = 0; block < HEAVY_BLOCKS + LIGHT_BLOCKS; block++) begin
      int level = SPACING_LEVEL + (block < HEAVY_BLOCKS ? 0 : block);
      for (int key = 0; key < NUM_FINE_TRIALS * SAMPLES; key++) begin
        events[key] = {8'd0, 8'd255, 16'(level)};
      end
      send_block(0, SPACING_FIRST_BLOCK + block, block < HEAVY_BLOCKS, events);
    end

    // Drain: the host takes writes again and the silent beams are lost
    repeat (100) @(negedge clk);
    host_stalled = 1'b0;
    lost_beams   = ~NUM_BEAMS'(1);
    while ((u_coi.u_decide.group_count != '0 || taken_records.size() != 0) &&
           drain_cycles < DRAIN_LIMIT) begin
      @(negedge clk);
      drain_cycles++;
    end

    $display("%0d beam-blocks ended, shortest spacing %0d cycles, queue peak %0d of %0d",
             blocks_ended, spacing_min, group_peak, pmt_coi_pkg::GROUP_DEPTH);
    $display("%0d records taken, %0d not sent", records_taken, taken_records.size());
    $display(
        "%0d heads left the queue at its forced level, the least %0d cycles before a block end",
        forced_pops, forced_margin);
    check(blocks_ended == HEAVY_BLOCKS + LIGHT_BLOCKS, "beam-blocks missing at clustering");
    check(taken_records.size() == 0, "records not sent");
    check(records_taken == OPEN_CLUSTERS * (HEAVY_BLOCKS - 1), $sformatf(
          "%0d records taken, expected %0d", records_taken, OPEN_CLUSTERS * (HEAVY_BLOCKS - 1)));
    check(spacing_min == SHORTEST_SPACING, $sformatf(
          "shortest spacing %0d, expected %0d", spacing_min, SHORTEST_SPACING));
    check(group_peak >= pmt_coi_pkg::GROUP_DEPTH - 1 && forced_pops >= HEAVY_BLOCKS - 2,
          "beam-block queue not held at its forced level");
  endtask

  task automatic run_stimulus();
    int           handle;
    string        line;
    int           beam;
    int           block;
    int           epoch_start;
    int           trial;
    int           sample;
    int           width;
    int           level;
    int           fraction;
    bit           open = 1'b0;
    string        ram;
    int           word;
    logic  [31:0] events      [int];

    handle = $fopen({directory, "/stim.txt"}, "r");
    if (handle == 0) $fatal(1, "no stim.txt");
    while ($fgets(
        line, handle
    )) begin
      if (line.substr(0, 0) == "B" || line.substr(0, 0) == "X") begin
        if (open) send_block(beam, block, 1'(epoch_start), events);
        events.delete();
        open = line.substr(0, 0) == "B";
        if (open) void'($sscanf(line, "B %d %d %d", beam, block, epoch_start));
      end else if (line.substr(0, 0) == "I") begin
        if (open) send_block(beam, block, 1'(epoch_start), events);
        events.delete();
        open = 1'b0;
        void'($sscanf(line, "I %s %d", ram, word));
        place_error(ram, word);
      end else if (line.substr(0, 0) == "E") begin
        void'($sscanf(line, "E %d %d %d %d %d", trial, sample, width, level, fraction));
        events[trial*SAMPLES+sample] = {8'(width), 8'(fraction), 16'(level)};
      end
    end
    $fclose(handle);
  endtask

  // ---------------------------------------------------------------------------
  // Main
  // ---------------------------------------------------------------------------
  initial begin
    if (!$value$plusargs("dir=%s", directory)) directory = ".";
    for (int bank = 0; bank < 2; bank++) begin
      cfg_search[bank]                            = '0;
      cfg_search[bank].detect.candidate_threshold = snr_t'(7 * 128);
      cfg_search[bank].detect.trigger_threshold   = snr_t'(10 * 128);
      cfg_search[bank].detect.cluster_trial_gap   = 16'd8;
      cfg_search[bank].detect.cluster_time_gap    = 8'd8;
      cfg_search[bank].detect.min_valid_fraction  = 8'd128;
      cfg_search[bank].detect.variance_reset      = 16'd1025;
    end
    cfg_output                 = '0;
    cfg_output.veto_beams      = 8'd2;
    cfg_output.decide_deadline = 32'h0100_0000;
    cfg_output.trigger_holdoff = 16'd16;
    cfg_output.time_shift      = 2'd0;
    cfg_output.trial_shift     = 4'd4;
    box.valid                  = 1'b0;
    spacing                    = $test$plusargs("spacing");
    if (spacing) begin
      for (int bank = 0; bank < 2; bank++) begin
        cfg_search[bank].detect.cluster_trial_gap = 16'd0;
      end
    end else begin
      load_expected();
    end

    reset = 1'b1;
    repeat (5) @(negedge clk);
    reset = 1'b0;

    // pmt_coi takes no mark during its map clear, and in pmt_top no result
    // reaches clustering that early
    repeat (CLEAR_CYCLES + 10) @(negedge clk);
    if (spacing) run_spacing();
    else run_stimulus();
    repeat (SETTLE_CYCLES) @(negedge clk);

    for (int beam = 0; beam < NUM_BEAMS; beam++) begin
      check(expected_records[beam].size() == 0, $sformatf(
            "%0d records of beam %0d missing", expected_records[beam].size(), beam));
    end
    check(expected_messages.size() == 0, $sformatf("%0d messages missing", expected_messages.size()
          ));
    check(expected_logs.size() == 0, $sformatf("%0d log entries missing", expected_logs.size()));
    check(dropped_seen == expected_dropped, $sformatf(
          "%0d log entries dropped, expected %0d", dropped_seen, expected_dropped));
    check(reports_seen == expected_reports, $sformatf(
          "%0d double-bit errors reported, expected %0d", reports_seen, expected_reports));
    for (int id = 0; id < COUNTERS; id++) begin
      if (!counted[id]) continue;
      for (int beam = 0; beam < NUM_BEAMS; beam++) begin
        check(seen_counts[id][beam] == expected_counts[id][beam], $sformatf(
              "counter %0d beam %0d is %0d, expected %0d",
              id,
              beam,
              seen_counts[id][beam],
              expected_counts[id][beam]
              ));
      end
    end
    $display("%0d records, %0d messages", records_seen, messages_seen);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED with %0d errors", errors);
    $finish;
  end

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $display("TEST FAILED: watchdog");
    $finish;
  end

endmodule
