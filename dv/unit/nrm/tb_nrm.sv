// =============================================================================
// tb_nrm.sv : normalization unit test against model spectra
// =============================================================================

module tb_nrm #(
    parameter bit ENABLE_ZERO_DM = 1'b1
);
  import pmt_pkg::*;

  timeunit 1ps; timeprecision 1ps;

  localparam int WORDS = NUM_CHANNELS / 8;
  localparam int BEATS = NUM_CHANNELS / 32;
  localparam int PAIRS = NUM_CHANNELS / 2;
  localparam int WATCHDOG_CYCLES = 2000000;
  localparam int UE_BEAT = 6;

  // ---------------------------------------------------------------------------
  // Clock, reset and the unit
  // ---------------------------------------------------------------------------
  logic clk = 1'b0;
  logic reset;

  always #1250 clk = !clk;

  cfg_search_t cfg_search[2];

  pmt_slot_if slot ();
  pmt_spectrum_if spectrum ();
  pmt_count_if count ();
  pmt_log_if log ();
  pmt_scrub_if scrub ();

  pmt_nrm #(
      .ENABLE_ZERO_DM(ENABLE_ZERO_DM)
  ) u_dut (
      .clk       (clk),
      .reset     (reset),
      .cfg_search(cfg_search),
      .slot      (slot),
      .spectrum  (spectrum),
      .count     (count),
      .log       (log),
      .scrub     (scrub)
  );

  string cases;
  int    errors = 0;
  int    cycle = 0;
  int    read_latency = 3;
  int    ready_percent = 70;
  bit    verbose = 1'b0;

  task automatic fail(input string text);
    $display("TEST FAILED: %s", text);
    errors++;
    $fatal(1, text);
  endtask

  always @(negedge clk) cycle++;

  // ---------------------------------------------------------------------------
  // Pool buffers and read responses
  // ---------------------------------------------------------------------------
  typedef struct {
    int due;
    int buffer;
    int word;
  } read_t;

  logic  [63:0] pool           [POOL_BUFFERS] [WORDS];
  int           pool_error_word[POOL_BUFFERS];
  bit           allocated      [POOL_BUFFERS];
  int           pending_reads  [POOL_BUFFERS];
  int           free_order     [           $];
  read_t        reads          [           $];
  int           frees_seen = 0;
  int           reads_seen = 0;

  always @(negedge clk) begin
    slot.read_data_valid = 1'b0;
    slot.read_error      = 1'b0;
    if (!reset) begin
      if (reads.size() > 0 && reads[0].due <= cycle) begin
        read_t answer;
        answer               = reads.pop_front();
        slot.read_data_valid = 1'b1;
        slot.read_data       = pool[answer.buffer][answer.word];
        slot.read_error      = answer.word == pool_error_word[answer.buffer];
        pending_reads[answer.buffer]--;
      end
      if (slot.read_valid) begin
        if (!allocated[slot.read_buffer])
          fail($sformatf("read of buffer %0d, which is not allocated", slot.read_buffer));
        reads.push_back('{due: cycle + read_latency, buffer: slot.read_buffer,
                        word: slot.read_word});
        pending_reads[slot.read_buffer]++;
        reads_seen++;
      end
      if (slot.free_valid) begin
        if (free_order.size() == 0) fail("buffer returned with none outstanding");
        if (slot.free_buffer != buffer_t'(free_order[0]))
          fail($sformatf("buffer %0d returned, expected %0d", slot.free_buffer, free_order[0]));
        if (pending_reads[slot.free_buffer] != 0)
          fail($sformatf("buffer %0d returned before its reads were answered", slot.free_buffer));
        allocated[slot.free_buffer] = 1'b0;
        void'(free_order.pop_front());
        frees_seen++;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Spectrum sink
  // ---------------------------------------------------------------------------
  int          spectra_fd;
  int          spectra_seen = 0;
  int          beat_index = 0;
  bit          hold_output = 1'b0;
  logic [31:0] expect_beam;
  logic [31:0] expect_seq;
  logic [31:0] expect_epoch;
  logic [31:0] expect_bank;
  logic [31:0] expect_invalid_from;
  logic [31:0] expect_counters;
  int          expected_totals     [int];

  task automatic check_beat();
    string kind;
    string text;
    logic [255:0] expected;
    int fields;
    logic invalid_expected;
    if (beat_index == 0) begin
      fields = $fscanf(
          spectra_fd,
          "%s %h %h %h %h %h %h\n",
          kind,
          expect_beam,
          expect_seq,
          expect_epoch,
          expect_bank,
          expect_invalid_from,
          expect_counters
      );
      if (fields != 7) fail("spectrum not expected");
    end
    if (spectrum.beam != beam_t'(expect_beam) || spectrum.seq != expect_seq ||
        spectrum.epoch_start != expect_epoch[0] || spectrum.bank != expect_bank[0])
      fail($sformatf(
           "spectrum beam %0d seq %h, expected beam %0d seq %h",
           spectrum.beam,
           spectrum.seq,
           expect_beam,
           expect_seq
           ));
    invalid_expected = expect_invalid_from != 32'hFF && beat_index >= int'(expect_invalid_from);
    if (spectrum.invalid != invalid_expected)
      fail($sformatf(
           "seq %h beat %0d invalid %0d, expected %0d",
           expect_seq,
           beat_index,
           spectrum.invalid,
           invalid_expected
           ));
    if (spectrum.last != (beat_index == BEATS - 1))
      fail($sformatf("seq %h beat %0d last is wrong", expect_seq, beat_index));
    fields = $fscanf(spectra_fd, "%s\n", text);
    if (text != "X") begin
      fields = $sscanf(text, "%h", expected);
      if (spectrum.data != expected) begin
        for (int k = 0; k < 32; k++) begin
          logic signed [7:0] seen_byte;
          logic signed [7:0] expected_byte;
          seen_byte     = spectrum.data[8*k+:8];
          expected_byte = expected[8*k+:8];
          if (seen_byte != expected_byte)
            $display(
                "beam %0d seq %h channel %0d: %0d, expected %0d",
                expect_beam,
                expect_seq,
                32 * beat_index + k,
                seen_byte,
                expected_byte
            );
        end
        fail($sformatf("seq %h beat %0d data differs", expect_seq, beat_index));
      end
    end
    beat_index++;
    if (beat_index == BEATS) begin
      beat_index = 0;
      spectra_seen++;
      for (int i = 0; i < 32; i++) begin
        if (expect_counters[i]) expected_totals[i*256+int'(expect_beam)] += 1;
      end
    end
  endtask

  // Drops the expected spectrum of a token lost to a reset
  task automatic skip_spectrum();
    string line;
    int fields;
    if (beat_index == 0)
      fields = $fscanf(
          spectra_fd,
          "%s %h %h %h %h %h %h\n",
          line,
          expect_beam,
          expect_seq,
          expect_epoch,
          expect_bank,
          expect_invalid_from,
          expect_counters
      );
    for (int b = beat_index; b < BEATS; b++) fields = $fscanf(spectra_fd, "%s\n", line);
    beat_index = 0;
    spectra_seen++;
    spectra_skipped++;
  endtask

  // Nothing is taken or offered while the unit is in reset
  logic reset_seen = 1'b0;

  always @(posedge clk) reset_seen <= reset;

  always @(negedge clk) begin
    if (reset && reset_seen && (slot.ready || spectrum.valid || slot.read_valid || slot.free_valid))
      fail("port active during reset");
  end

  always @(negedge clk) begin
    spectrum.ready = !hold_output && ($urandom_range(99) < ready_percent);
    scrub.tick = $urandom_range(99) < 3;
    if (!reset && spectrum.valid && spectrum.ready) check_beat();
  end

  // ---------------------------------------------------------------------------
  // Counter and log monitors
  // ---------------------------------------------------------------------------
  int    totals[int];
  string log_seen[$];
  logic  log_held = 1'b0;

  assign log.ready = !log_held;

  always @(negedge clk) begin
    if (!reset && count.valid) totals[int'(count.counter)*256+int'(count.beam)] += 1;
    if (!reset && log.valid && log.ready) begin
      if (log.event_entry.unit != UNIT_NRM) fail("log unit is not UNIT_NRM");
      log_seen.push_back(
          $sformatf(
          "%02x %02x %08x", log.event_entry.code, log.event_entry.beam, log.event_entry.info));
    end
  end

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------
  int tokens_sent = 0;
  int resets_seen = 0;
  int spectra_skipped = 0;

  task automatic wait_idle();
    while (spectra_seen != tokens_sent || free_order.size() != 0) @(negedge clk);
    repeat (5) @(negedge clk);
  endtask

  task automatic send_token(input slot_token_t token);
    slot.valid = 1'b1;
    slot.token = token;
    while (!slot.ready) @(negedge clk);
    @(negedge clk);
    slot.valid = 1'b0;
    tokens_sent++;
  endtask

  task automatic inject_buffer_error(input seq_t seq);
    logic [$clog2(2*BEATS)-1:0] address;
    $display("%0t buffer error armed for seq %h", $time, seq);
    while (!(spectrum.valid && spectrum.seq == seq)) @(negedge clk);
    repeat (20) @(negedge clk);
    $display("%0t buffer error injected in half %0d", $time, u_dut.emit_half);
    address = {u_dut.emit_half, ($clog2(BEATS))'(UE_BEAT)};
    u_dut.u_buffer.u_ram.storage[address][5] = !u_dut.u_buffer.u_ram.storage[address][5];
    u_dut.u_buffer.u_ram.storage[address][77] = !u_dut.u_buffer.u_ram.storage[address][77];
    hold_output = 1'b0;
  endtask

  logic stimulus_done = 1'b0;
  logic inject_armed = 1'b0;
  seq_t inject_seq;

  initial begin
    forever begin
      @(negedge clk);
      if (inject_armed) begin
        inject_buffer_error(inject_seq);
        inject_armed = 1'b0;
      end
    end
  end

  initial begin
    int fd;
    int fields;
    string kind;
    logic [31:0] a;
    logic [31:0] b;
    logic [31:0] c;
    logic [31:0] d;
    logic [31:0] e;
    logic [31:0] f;
    logic [31:0] g;
    logic [31:0] h;
    logic [NUM_CHANNELS-1:0] mask;
    logic [63:0] word;
    slot_token_t token;
    bit buffer_error_next = 1'b0;

    if (!$value$plusargs("cases=%s", cases)) cases = ".";
    void'($value$plusargs("latency=%d", read_latency));
    void'($value$plusargs("ready=%d", ready_percent));
    verbose = $test$plusargs("verbose");
    for (int i = 0; i < 2; i++) cfg_search[i] = '0;
    slot.valid = 1'b0;
    slot.token = '0;
    slot.read_data = '0;
    for (int i = 0; i < POOL_BUFFERS; i++) begin
      allocated[i] = 1'b0;
      pending_reads[i] = 0;
      pool_error_word[i] = -1;
    end
    reset = 1'b1;
    repeat (10) @(negedge clk);
    reset = 1'b0;

    fd = $fopen({cases, "/stimulus.txt"}, "r");
    if (fd == 0) fail("stimulus.txt missing");
    while ($fscanf(
        fd, "%s", kind
    ) == 1) begin
      case (kind)
        "K": begin
          fields = $fscanf(fd, "%h %h %h %h %h %h %h\n", a, b, c, d, e, f, mask);
          wait_idle();
          cfg_search[a[0]].normalize.mean_shift       = b[3:0];
          cfg_search[a[0]].normalize.variance_shift   = c[3:0];
          cfg_search[a[0]].normalize.clip_level       = d[6:0];
          cfg_search[a[0]].normalize.zero_dm_enable   = e[0];
          cfg_search[a[0]].normalize.initial_variance = f;
          cfg_search[a[0]].normalize.channel_mask     = mask;
        end
        "T": begin
          fields            = $fscanf(fd, "%h %h %h %h %h %h %h %h\n", a, b, c, d, e, f, g, h);
          token             = '0;
          token.beam        = beam_t'(a);
          token.seq         = b;
          token.epoch_start = c[0];
          token.bank        = d[0];
          token.has_buffer  = e[0];
          token.buffer      = buffer_t'(f);
          token.present     = g[CHANNEL_BLOCKS-1:0];
          if (token.has_buffer) begin
            while (allocated[token.buffer]) @(negedge clk);
            for (int w = 0; w < WORDS; w++) begin
              fields = $fscanf(fd, "%s %h\n", kind, word);
              pool[token.buffer][w] = word;
            end
            pool_error_word[token.buffer] = (h == 32'hFFFF) ? -1 : int'(h);
            allocated[token.buffer] = 1'b1;
            free_order.push_back(int'(token.buffer));
          end
          if (buffer_error_next) hold_output = 1'b1;
          send_token(token);
          if (buffer_error_next) begin
            buffer_error_next = 1'b0;
            inject_seq        = token.seq;
            inject_armed      = 1'b1;
          end
        end
        "S": begin
          fields = $fscanf(fd, "%h %h\n", a, b);
          wait_idle();
          begin
            int address;
            address = int'(a) * PAIRS + int'(b);
            u_dut.u_stats.u_ram.u_ram.storage[address][2]  = !u_dut.u_stats.u_ram.u_ram.storage[address][2];
            u_dut.u_stats.u_ram.u_ram.storage[address][61] = !u_dut.u_stats.u_ram.u_ram.storage[address][61];
          end
        end
        "U": begin
          wait_idle();
          buffer_error_next = 1'b1;
        end
        "W": begin
          fields = $fscanf(fd, "%d\n", a);
          wait_idle();
          repeat (int'(a)) @(negedge clk);
        end
        "L": begin
          fields = $fscanf(fd, "%h\n", a);
          wait_idle();
          log_held = a[0];
        end
        "R": begin
          fields = $fscanf(fd, "%d\n", a);
          while (tokens_sent - spectra_seen > 1) @(negedge clk);
          repeat (30) @(negedge clk);
          reset = 1'b1;
          reads.delete();
          free_order.delete();
          for (int i = 0; i < POOL_BUFFERS; i++) begin
            allocated[i] = 1'b0;
            pending_reads[i] = 0;
          end
          while (spectra_seen < tokens_sent) skip_spectrum();
          resets_seen++;
          repeat (int'(a)) @(negedge clk);
          reset = 1'b0;
        end
        default: fail($sformatf("unknown stimulus %s", kind));
      endcase
    end
    $fclose(fd);
    wait_idle();
    repeat (50) @(negedge clk);
    stimulus_done = 1'b1;
  end

  // ---------------------------------------------------------------------------
  // End of test
  // ---------------------------------------------------------------------------
  initial begin
    int waited = 0;
    if (!$value$plusargs("cases=%s", cases)) cases = ".";
    spectra_fd = $fopen({cases, "/spectra.txt"}, "r");
    if (spectra_fd == 0) fail("spectra.txt missing");
    while (!stimulus_done) begin
      @(negedge clk);
      waited++;
      if (waited > WATCHDOG_CYCLES) begin
        $display("tokens %0d, spectra %0d, beat %0d, buffers outstanding %0d, reads queued %0d",
                 tokens_sent, spectra_seen, beat_index, free_order.size(), reads.size());
        $display("hold %0d state %0d half_full %0d%0d busy %0d%0d emit_active %0d valid %0d",
                 hold_output, u_dut.state, u_dut.half_full[0], u_dut.half_full[1],
                 u_dut.half_busy[0], u_dut.half_busy[1], u_dut.emit_active, spectrum.valid);
        fail("watchdog expired");
      end
    end
    check_totals();
    check_log();
    if (spectra_seen != tokens_sent) fail("spectra missing");
    if (resets_seen == 0) fail("no reset in mid-traffic");
    $display("spectra %0d (%0d lost to the reset), reads %0d, buffers returned %0d, log events %0d",
             spectra_seen, spectra_skipped, reads_seen, frees_seen, log_seen.size());
    if (errors == 0) $display("TEST PASSED");
    $finish;
  end

  task automatic check_totals();
    int expected[int];
    int fd;
    int lost;
    expected = expected_totals;
    fd = $fopen({cases, "/lost.txt"}, "r");
    if (fd == 0 || $fscanf(fd, "%d", lost) != 1) fail("lost.txt missing");
    $fclose(fd);
    if (lost > 0) expected[int'(NRM_LOG_LOST)*256] = lost;
    foreach (expected[key]) begin
      if (!totals.exists(key) || totals[key] != expected[key])
        fail($sformatf(
             "counter %0d beam %0d is %0d, expected %0d",
             key / 256,
             key % 256,
             totals.exists(
                 key
             ) ? totals[key] : 0,
             expected[key]
             ));
    end
    foreach (totals[key]) begin
      if (!expected.exists(key))
        fail($sformatf("counter %0d beam %0d is %0d, expected 0", key / 256, key % 256, totals[key]
             ));
    end
  endtask

  task automatic check_log();
    int fd;
    string code;
    string beam;
    string info;
    string expected[$];
    fd = $fopen({cases, "/log.txt"}, "r");
    while ($fscanf(
        fd, "%s %s %s\n", code, beam, info
    ) == 3) begin
      expected.push_back({code, " ", beam, " ", info});
    end
    $fclose(fd);
    expected.sort();
    log_seen.sort();
    if (expected.size() != log_seen.size())
      fail($sformatf("%0d log events, expected %0d", log_seen.size(), expected.size()));
    foreach (expected[i]) begin
      if (expected[i] != log_seen[i])
        fail($sformatf("log event %s, expected %s", log_seen[i], expected[i]));
    end
  endtask

endmodule
