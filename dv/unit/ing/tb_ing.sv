// =============================================================================
// tb_ing.sv : ingest unit test against scapy frames and model results
// =============================================================================

module tb_ing;
  import pmt_pkg::*;

  timeunit 1ps; timeprecision 1ps;

  localparam int WATCHDOG_CYCLES = 400000;
  localparam int RESET_READY_LIMIT = 40;

  // ---------------------------------------------------------------------------
  // Clocks, resets and the unit
  // ---------------------------------------------------------------------------
  logic mac_clk = 1'b0;
  logic clk = 1'b0;
  logic mac_reset;
  logic reset;

  always #1280 mac_clk = !mac_clk;
  always #1250 clk = !clk;

  logic                          tvalid;
  logic                          tready;
  logic         [MAC_DATA_W-1:0] tdata;
  logic         [           7:0] tkeep;
  logic                          tlast;
  logic         [           0:0] tuser;
  cfg_network_t                  cfg_network;
  binding_t                      bindings    [BINDING_ENTRIES];
  logic                          log_ready;

  pmt_pkt_if pkt ();
  pmt_count_if count ();
  pmt_log_if log ();

  assign log.ready = log_ready;

  pmt_ing u_dut (
      .mac_clk          (mac_clk),
      .mac_reset        (mac_reset),
      .s_axis_mac_tvalid(tvalid),
      .s_axis_mac_tready(tready),
      .s_axis_mac_tdata (tdata),
      .s_axis_mac_tkeep (tkeep),
      .s_axis_mac_tlast (tlast),
      .s_axis_mac_tuser (tuser),
      .clk              (clk),
      .reset            (reset),
      .cfg_network      (cfg_network),
      .bindings         (bindings),
      .pkt              (pkt),
      .count            (count),
      .log              (log)
  );

  string cases;
  int    errors = 0;
  bit    verbose = 1'b0;

  initial verbose = $test$plusargs("verbose");

  task automatic fail(input string text);
    $display("TEST FAILED: %s", text);
    errors++;
    $fatal(1, text);
  endtask

  // ---------------------------------------------------------------------------
  // Configuration
  // ---------------------------------------------------------------------------
  task automatic load_config();
    int fd;
    int fields;
    logic [47:0] mac;
    logic [31:0] ip;
    logic [15:0] port;
    logic [11:0] vid;
    logic [3:0] valid;
    logic [7:0] first;
    logic [7:0] last;
    fd = $fopen({cases, "/config.txt"}, "r");
    if (fd == 0) fail("config.txt missing");
    fields = $fscanf(fd, "%h %h %h %h\n", mac, ip, port, vid);
    cfg_network.station_mac = mac;
    cfg_network.station_ip  = ip;
    cfg_network.udp_port    = port;
    cfg_network.port_vid    = vid;
    for (int e = 0; e < BINDING_ENTRIES; e++) begin
      fields                 = $fscanf(fd, "%h %h %h %h %h\n", valid, vid, mac, first, last);
      bindings[e].valid      = valid[0];
      bindings[e].vid        = vid;
      bindings[e].source_mac = mac;
      bindings[e].beam_first = first;
      bindings[e].beam_last  = last;
    end
    $fclose(fd);
  endtask

  // ---------------------------------------------------------------------------
  // MAC driver
  // ---------------------------------------------------------------------------
  // Signals change at negedge; TREADY seen at a negedge holds at the next
  // posedge, where the beat transfers.
  int beats_sent = 0;

  task automatic send_beat(input int idle, input logic [63:0] data, input logic [7:0] keep,
                           input logic last, input logic user);
    tvalid = 1'b0;
    repeat (idle) @(negedge mac_clk);
    tvalid = 1'b1;
    tdata  = data;
    tkeep  = keep;
    tlast  = last;
    tuser  = user;
    while (!tready) @(negedge mac_clk);
    @(negedge mac_clk);
    tvalid = 1'b0;
    beats_sent++;
  endtask

  task automatic pulse_mac_reset(input int cycles);
    @(negedge mac_clk);
    tvalid    = 1'b0;
    mac_reset = 1'b1;
    repeat (cycles) @(negedge mac_clk);
    mac_reset = 1'b0;
  endtask

  logic core_reset_request = 1'b0;

  task automatic pulse_core_reset(input int cycles);
    @(negedge clk);
    reset = 1'b1;
    repeat (cycles) @(negedge clk);
    reset = 1'b0;
    @(negedge mac_clk);
  endtask

  logic stimulus_done = 1'b0;

  initial begin
    int fd;
    int fields;
    string kind;
    int idle;
    logic [63:0] data;
    logic [7:0] keep;
    int last;
    int user;
    int value;

    if (!$value$plusargs("cases=%s", cases)) cases = ".";
    load_config();
    tvalid    = 1'b0;
    tdata     = '0;
    tkeep     = '0;
    tlast     = 1'b0;
    tuser     = '0;
    log_ready = 1'b1;
    mac_reset = 1'b1;
    reset     = 1'b1;
    repeat (10) @(negedge clk);
    reset = 1'b0;
    repeat (4) @(negedge mac_clk);
    mac_reset = 1'b0;
    repeat (40) @(negedge mac_clk);

    fd = $fopen({cases, "/stimulus.txt"}, "r");
    if (fd == 0) fail("stimulus.txt missing");
    while ($fscanf(
        fd, "%s", kind
    ) == 1) begin
      case (kind)
        "B": begin
          fields = $fscanf(fd, "%d %h %h %d %d\n", idle, data, keep, last, user);
          send_beat(idle, data, keep, last[0], user[0]);
        end
        "M": begin
          fields = $fscanf(fd, "%d\n", value);
          pulse_mac_reset(value);
        end
        "C": begin
          fields = $fscanf(fd, "%d\n", value);
          pulse_core_reset(value);
        end
        "L": begin
          fields = $fscanf(fd, "%d\n", value);
          @(negedge clk);
          log_ready = value[0];
          @(negedge mac_clk);
        end
        "W": begin
          fields = $fscanf(fd, "%d\n", value);
          repeat (value) @(negedge clk);
          @(negedge mac_clk);
        end
        default: fail($sformatf("unknown stimulus %s", kind));
      endcase
    end
    $fclose(fd);
    repeat (500) @(negedge clk);
    stimulus_done = 1'b1;
  end

  // ---------------------------------------------------------------------------
  // TREADY during and after resets
  // ---------------------------------------------------------------------------
  int   mac_cycles_since_core_reset = 0;
  int   cycles_waiting_ready = 0;
  logic waiting_ready = 1'b0;
  int   resets_checked = 0;

  always @(negedge mac_clk) begin
    if (mac_reset && tready) fail("TREADY high during mac_reset");
    if (reset) begin
      mac_cycles_since_core_reset++;
      if (mac_cycles_since_core_reset > 4 && tready) fail("TREADY high during core reset");
    end else begin
      mac_cycles_since_core_reset = 0;
    end
    if (mac_reset || reset) begin
      waiting_ready = 1'b1;
      cycles_waiting_ready = 0;
    end else if (waiting_ready) begin
      cycles_waiting_ready++;
      if (tready) begin
        waiting_ready = 1'b0;
        resets_checked++;
      end else if (cycles_waiting_ready > RESET_READY_LIMIT) begin
        fail("TREADY did not return after a reset");
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Packet monitor
  // ---------------------------------------------------------------------------
  int                    packet_fd;
  logic                  in_packet = 1'b0;
  beam_t                 packet_beam;
  channel_block_t        packet_block;
  seq_t                  packet_seq;
  int                    packet_words;
  logic           [63:0] packet_data         [32];
  int                    packets_checked = 0;

  task automatic check_packet(input logic good);
    string kind;
    int fields;
    logic [31:0] beam;
    logic [31:0] block;
    logic [31:0] seq;
    logic [31:0] words;
    int expect_good;
    logic [63:0] word;
    fields = $fscanf(packet_fd, "%s %h %h %h %h %d\n", kind, beam, block, seq, words, expect_good);
    if (fields != 6 || kind != "P") fail("packet not expected");
    if (beam_t'(beam) != packet_beam || channel_block_t'(block) != packet_block || seq != packet_seq)
      fail($sformatf(
           "packet header %0d/%0d/%h, expected %0d/%0d/%h",
           packet_beam,
           packet_block,
           packet_seq,
           beam,
           block,
           seq
           ));
    if (words != 32'hFF && words != 32'(packet_words))
      fail($sformatf("packet seq %h has %0d words, expected %0d", seq, packet_words, words));
    if (good != expect_good[0])
      fail($sformatf("packet seq %h good %0d, expected %0d", seq, good, expect_good));
    if (expect_good != 0) begin
      for (int j = 0; j < 32; j++) begin
        fields = $fscanf(packet_fd, "%s %h\n", kind, word);
        if (word != packet_data[j])
          fail($sformatf("packet seq %h word %0d is %h, expected %h", seq, j, packet_data[j], word
               ));
      end
    end
    packets_checked++;
  endtask

  always @(negedge clk) begin
    if (reset) begin
      in_packet = 1'b0;
    end else begin
      if (int'(pkt.start) + int'(pkt.word_valid) + int'(pkt.done) > 1)
        fail("start, word_valid and done in one cycle");
      if (pkt.start) begin
        if (in_packet) fail("start inside a packet");
        in_packet    = 1'b1;
        packet_beam  = pkt.beam;
        packet_block = pkt.channel_block;
        packet_seq   = pkt.seq;
        packet_words = 0;
      end
      if (pkt.word_valid) begin
        if (!in_packet) fail("word outside a packet");
        if (packet_words < 32) packet_data[packet_words] = pkt.word;
        packet_words++;
      end
      if (pkt.done) begin
        if (verbose)
          $display(
              "%0t packet seq %h words %0d good %0d", $time, packet_seq, packet_words, pkt.good
          );
        if (!in_packet) fail("done outside a packet");
        in_packet = 1'b0;
        check_packet(pkt.good);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Counter and log monitors
  // ---------------------------------------------------------------------------
  int totals[int];
  int log_fd;
  int log_checked = 0;

  always @(negedge clk) begin
    if (!reset && count.valid) begin
      if (verbose) $display("%0t count %0d beam %0d", $time, count.counter, count.beam);
      totals[int'(count.counter)*256+int'(count.beam)] += 1;
    end
    if (verbose && log.valid)
      $display("%0t log valid ready %0d code %0d", $time, log.ready, log.event_entry.code);
    if (!reset && log.valid && log.ready) begin
      int fields;
      logic [7:0] code;
      logic [7:0] beam;
      logic [31:0] info;
      fields = $fscanf(log_fd, "%h %h %h\n", code, beam, info);
      if (fields != 3) fail("log event not expected");
      if (log.event_entry.unit != UNIT_ING || log.event_entry.code != code ||
          log.event_entry.beam != beam || log.event_entry.info != info)
        fail($sformatf(
             "log %0d/%0d/%h, expected %0d/%0d/%h",
             log.event_entry.code,
             log.event_entry.beam,
             log.event_entry.info,
             code,
             beam,
             info
             ));
      log_checked++;
    end
  end

  // ---------------------------------------------------------------------------
  // End of test
  // ---------------------------------------------------------------------------
  initial begin
    int cycles = 0;
    if (!$value$plusargs("cases=%s", cases)) cases = ".";
    packet_fd = $fopen({cases, "/packets.txt"}, "r");
    log_fd    = $fopen({cases, "/log.txt"}, "r");
    if (packet_fd == 0 || log_fd == 0) fail("expected results missing");
    while (!stimulus_done) begin
      @(negedge clk);
      cycles++;
      if (cycles > WATCHDOG_CYCLES) fail("watchdog expired");
    end
    check_totals();
    if (!$feof(packet_fd)) begin
      string rest;
      if ($fscanf(packet_fd, "%s", rest) == 1) fail("expected packets not seen");
    end
    if (!$feof(log_fd)) begin
      string rest;
      if ($fscanf(log_fd, "%s", rest) == 1) fail("expected log events not seen");
    end
    if (resets_checked < 4) fail("resets not all seen");
    $display("packets %0d, log events %0d, beats %0d, resets %0d", packets_checked, log_checked,
             beats_sent, resets_checked);
    if (errors == 0) $display("TEST PASSED");
    $finish;
  end

  task automatic check_totals();
    int fd;
    int ident;
    int beam;
    int total;
    int expected[int];
    fd = $fopen({cases, "/counts.txt"}, "r");
    while ($fscanf(
        fd, "%d %d %d\n", ident, beam, total
    ) == 3) begin
      expected[ident*256+beam] = total;
    end
    $fclose(fd);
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

endmodule
