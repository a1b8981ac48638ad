// =============================================================================
// pmt_tb_trigger_monitor.svh : trigger messages against the reference model
// =============================================================================

class pmt_tb_trigger_monitor;
  localparam int MESSAGE_BEATS = 4;
  localparam logic [7:0] MESSAGE_FORMAT = 8'h01;

  typedef struct {
    int unsigned beam;
    bit          exact;
    logic [15:0] number;
    logic [63:0] beats[MESSAGE_BEATS];
  } message_t;

  virtual pmt_tb_trigger_if        vif;

  // Random TREADY, or held low while stalled is set; with stall_at_beat set,
  // stalled is set once that many beats of a message have been taken
  int unsigned                     ready_percent;
  bit                              stalled;
  int unsigned                     stall_at_beat;

  message_t                        expected           [    NUM_BEAMS] [$];
  int unsigned                     expected_total;
  logic                     [63:0] beats              [MESSAGE_BEATS];
  int unsigned                     beat_index;
  bit                              have_sequence;
  logic                     [15:0] last_sequence;
  logic                     [15:0] first_sequence;

  // Progress and results
  int unsigned                     messages;
  int unsigned                     cut_messages;
  int unsigned                     matched;
  int unsigned                     errors;
  longint unsigned                 beats_taken;
  longint unsigned                 last_message_time;
  longint unsigned                 last_message_cycle;
  longint unsigned                 cycle;

  function new(virtual pmt_tb_trigger_if vif);
    this.vif = vif;
  endfunction

  // ---------------------------------------------------------------------------
  // Expected messages file
  // ---------------------------------------------------------------------------
  function int unsigned load(string path);
    int                 fd;
    string              line;
    message_t           message;
    int unsigned        exact;
    int unsigned        number;
    logic        [63:0] beat0;
    logic        [63:0] beat1;
    logic        [63:0] beat2;
    logic        [63:0] beat3;

    foreach (expected[beam]) expected[beam].delete();
    expected_total = 0;
    messages       = 0;
    matched        = 0;
    beat_index     = 0;
    have_sequence  = 1'b0;
    first_sequence = 16'hFFFF;
    fd             = $fopen(path, "r");
    if (fd == 0) begin
      pmt_tb_log::error("trigger monitor", $sformatf("cannot open %s", path));
      return 0;
    end
    while ($fgets(
        line, fd
    ) != 0) begin
      if ($sscanf(
              line, "%d %d %d %h %h %h %h", message.beam, exact, number, beat0, beat1, beat2, beat3
          ) != 7 || message.beam >= NUM_BEAMS) begin
        pmt_tb_log::error("trigger monitor", $sformatf("bad line in %s: %s", path, line));
        continue;
      end
      message.exact    = exact != 0;
      message.number   = 16'(number);
      message.beats[0] = beat0;
      message.beats[1] = beat1;
      message.beats[2] = beat2;
      message.beats[3] = beat3;
      expected[message.beam].push_back(message);
      if (message.number < first_sequence) first_sequence = message.number;
      expected_total++;
    end
    $fclose(fd);
    return expected_total;
  endfunction

  function int unsigned outstanding();
    int unsigned count = 0;
    foreach (expected[beam]) count += expected[beam].size();
    return count;
  endfunction

  // ---------------------------------------------------------------------------
  // Message text
  // ---------------------------------------------------------------------------
  static function string describe(logic [63:0] message[MESSAGE_BEATS]);
    return $sformatf(
        "sequence %0d beam %0d format 0x%02h peak_seq 0x%08h trial %0d snr 0x%04h width %0d flags 0x%02h coincidence %0d start 0x%08h end 0x%08h dump_start 0x%08h sweep %0d record_sequence %0d",
        message[0][15:0],
        message[0][23:16],
        message[0][31:24],
        message[0][63:32],
        message[1][15:0],
        message[1][31:16],
        message[1][39:32],
        message[1][47:40],
        message[1][63:48],
        message[2][31:0],
        message[2][63:32],
        message[3][31:0],
        message[3][47:32],
        message[3][63:48]
    );
  endfunction

  function void fail(string text);
    errors++;
    pmt_tb_log::error("trigger monitor", text);
  endfunction

  // ---------------------------------------------------------------------------
  // One complete message
  // ---------------------------------------------------------------------------
  function void check_message();
    int unsigned beam = int'(beats[0][23:16]);
    message_t    want;
    bit          same;

    messages++;
    last_message_time  = $time;
    last_message_cycle = cycle;
    if (beats[0][31:24] !== MESSAGE_FORMAT) begin
      fail($sformatf("message %0d has format 0x%02h: %s", messages, beats[0][31:24], describe(beats)
           ));
    end
    if (beam >= NUM_BEAMS) begin
      fail($sformatf("message %0d names beam %0d: %s", messages, beam, describe(beats)));
      return;
    end

    // Message sequence numbers are consecutive unless the model drops one
    if (expected[beam].size() == 0) begin
      fail($sformatf("unexpected message %0d of beam %0d: %s", messages, beam, describe(beats)));
      return;
    end
    want = expected[beam].pop_front();
    if (!want.exact && have_sequence && beats[0][15:0] !== last_sequence + 16'd1) begin
      fail($sformatf(
           "message %0d has sequence %0d after %0d", messages, beats[0][15:0], last_sequence));
    end
    if (!want.exact && !have_sequence && beats[0][15:0] !== first_sequence) begin
      fail($sformatf("first message has sequence %0d, expected %0d", beats[0][15:0], first_sequence
           ));
    end
    have_sequence = 1'b1;
    last_sequence = beats[0][15:0];

    same = want.exact ? beats[0] === want.beats[0] : beats[0][63:16] === want.beats[0][63:16];
    for (int i = 1; i < MESSAGE_BEATS; i++) same &= beats[i] === want.beats[i];
    if (!same) begin
      fail($sformatf(
           "beam %0d message differs\n  seen     %s\n  expected %s",
           beam,
           describe(
               beats
           ),
           describe(
               want.beats
           )
           ));
    end else begin
      matched++;
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Stream
  // ---------------------------------------------------------------------------
  // A core reset cuts the message in progress; the receiver drops it
  function void reset_seen();
    if (beat_index != 0) begin
      cut_messages++;
      pmt_tb_log::note("trigger monitor", $sformatf(
                       "core reset cut a message after %0d beats", beat_index));
    end
    beat_index    = 0;
    have_sequence = 1'b0;
  endfunction

  function void step();
    cycle++;
    if (vif.reset_n !== 1'b1) begin
      reset_seen();
    end else if (vif.tvalid === 1'b1 && vif.tready === 1'b1) begin
      beats_taken++;
      if ($isunknown(vif.tdata) || $isunknown(vif.tlast)) begin
        fail($sformatf(
             "beat %0d of a message is unknown: 0x%h last %b", beat_index, vif.tdata, vif.tlast));
      end
      beats[beat_index] = vif.tdata;
      if (vif.tlast !== (beat_index == MESSAGE_BEATS - 1)) begin
        fail($sformatf("TLAST is %b on beat %0d of a message", vif.tlast, beat_index));
        beat_index = 0;
      end else if (beat_index == MESSAGE_BEATS - 1) begin
        check_message();
        beat_index = 0;
      end else begin
        beat_index++;
      end
    end else if (vif.tvalid !== 1'b0 && vif.tvalid !== 1'b1) begin
      fail("m_axis_trigger_tvalid is unknown outside reset");
    end
    if (stall_at_beat != 0 && beat_index == stall_at_beat) stalled = 1'b1;
    vif.tready <= !stalled && $urandom_range(99, 0) < ready_percent;
  endfunction

  task run();
    forever begin
      @(posedge vif.clk);
      step();
    end
  endtask

  // Holds a message after some of its beats and waits for that point
  task automatic hold_mid_message(int unsigned beats_done);
    stall_at_beat = beats_done;
    while (!stalled) @(posedge vif.clk);
    stall_at_beat = 0;
  endtask

  // ---------------------------------------------------------------------------
  // End of a phase
  // ---------------------------------------------------------------------------
  function void finish(string phase, bit prefix);
    string allowance = "";
    if (prefix) allowance = " (allowed after the reset)";
    if (!prefix) begin
      foreach (expected[beam]) begin
        foreach (expected[beam][index]) begin
          fail($sformatf(
               "%s: missing message of beam %0d: %s",
               phase,
               beam,
               describe(
                   expected[beam][index].beats
               )
               ));
        end
      end
    end
    $display(
        "trigger %s: %0d expected, %0d received, %0d matched, %0d still expected%s, %0d beats taken",
        phase, expected_total, messages, matched, outstanding(), allowance, beats_taken);
  endfunction
endclass
