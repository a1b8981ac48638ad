// =============================================================================
// tb_dma.sv : host ring writes, drops, coalescing and reset
// =============================================================================
`timescale 1ns / 1ps

module tb_dma;
  import pmt_pkg::*;

  // Counter ids and log codes from the host ring specification
  localparam int WRITTEN = 0, RING_FULL = 1, FIFO_FULL = 2, DISABLED = 3, WRITE_ERROR = 4;
  localparam logic [63:0] RING_BASE = 64'h0000_0012_3456_7000;

  logic                clk = 1'b0;
  logic                reset;
  cfg_output_t         cfg_output;
  logic        [ 31:0] ring_consumer;
  logic        [ 31:0] ring_producer;
  logic                interrupt_request;

  logic        [ 63:0] awaddr;
  logic        [  7:0] awlen;
  logic        [  2:0] awsize;
  logic        [  1:0] awburst;
  logic                awvalid;
  logic                awready;
  logic        [127:0] wdata;
  logic        [ 15:0] wstrb;
  logic                wlast;
  logic                wvalid;
  logic                wready;
  logic        [  1:0] bresp;
  logic                bvalid;
  logic                bready;

  pmt_record_if record_port ();
  pmt_count_if count_port ();
  pmt_log_if log_port ();

  always #5 clk = ~clk;

  pmt_dma dut (
      .clk               (clk),
      .reset             (reset),
      .cfg_output        (cfg_output),
      .ring_consumer     (ring_consumer),
      .ring_producer     (ring_producer),
      .interrupt_request (interrupt_request),
      .record            (record_port.sink),
      .m_axi_host_awaddr (awaddr),
      .m_axi_host_awlen  (awlen),
      .m_axi_host_awsize (awsize),
      .m_axi_host_awburst(awburst),
      .m_axi_host_awvalid(awvalid),
      .m_axi_host_awready(awready),
      .m_axi_host_wdata  (wdata),
      .m_axi_host_wstrb  (wstrb),
      .m_axi_host_wlast  (wlast),
      .m_axi_host_wvalid (wvalid),
      .m_axi_host_wready (wready),
      .m_axi_host_bresp  (bresp),
      .m_axi_host_bvalid (bvalid),
      .m_axi_host_bready (bready),
      .count             (count_port.source),
      .log               (log_port.sink)
  );

  int errors = 0;

  task automatic fail(input string message);
    $display("ERROR at %0t: %s", $time, message);
    errors++;
  endtask

  // ---------------------------------------------------------------------------
  // Host memory model
  // ---------------------------------------------------------------------------
  int             aw_ready_percent = 100;
  int             w_ready_percent = 100;
  bit             aw_stall = 0;
  int             b_latency_max = 0;
  logic   [127:0] memory                 [longint];
  longint         aw_queue               [$];
  logic   [127:0] w_queue                [$];
  int             w_beat = 0;
  int             error_slot = -1;

  typedef struct {
    longint ready_time;
    logic [1:0] response;
  } response_t;

  response_t         b_queue       [$];
  longint            cycle = 0;
  bit                aw_taken;
  bit                w_taken;
  bit                b_taken;

  logic      [ 63:0] awaddr_taken;
  logic      [  7:0] awlen_taken;
  logic      [  2:0] awsize_taken;
  logic      [  1:0] awburst_taken;
  logic      [127:0] wdata_taken;
  logic      [ 15:0] wstrb_taken;
  logic              wlast_taken;

  // Channel values are captured at the clock edge of their handshake
  always @(posedge clk) begin
    cycle++;
    aw_taken      = awvalid && awready;
    w_taken       = wvalid && wready;
    b_taken       = bvalid && bready;
    awaddr_taken  = awaddr;
    awlen_taken   = awlen;
    awsize_taken  = awsize;
    awburst_taken = awburst;
    wdata_taken   = wdata;
    wstrb_taken   = wstrb;
    wlast_taken   = wlast;
  end

  always @(negedge clk) begin
    if (reset) begin
      aw_queue.delete();
      w_queue.delete();
      b_queue.delete();
      w_beat  = 0;
      awready = 1'b0;
      wready  = 1'b0;
      bvalid  = 1'b0;
    end else begin
      if (aw_taken) begin
        if (awlen_taken !== 8'd1 || awsize_taken !== 3'd4 || awburst_taken !== 2'b01) begin
          fail("AW burst shape");
        end
        if (awaddr_taken[4:0] !== 5'h0 || (awaddr_taken[11:0] + 32) > 4096) fail("AW crosses 4 KB");
        aw_queue.push_back(longint'(awaddr_taken));
      end
      if (w_taken) begin
        if (wstrb_taken !== 16'hFFFF) fail("W strobes");
        if (wlast_taken !== (w_beat == 1)) fail("WLAST on the wrong beat");
        w_queue.push_back(wdata_taken);
        w_beat = (w_beat + 1) % 2;
      end
      if (b_taken) void'(b_queue.pop_front());
      aw_taken = 0;
      w_taken  = 0;
      b_taken  = 0;

      // A burst is stored once its address and both beats have arrived
      while (aw_queue.size() != 0 && w_queue.size() >= 2) begin
        longint address;
        longint slot;
        response_t response;
        address = aw_queue.pop_front();
        memory[address>>4] = w_queue.pop_front();
        memory[(address>>4)+1] = w_queue.pop_front();
        slot = (address - longint'(cfg_output.ring_base)) / 32;
        response.ready_time = cycle + $urandom_range(0, b_latency_max);
        response.response = (slot == error_slot) ? 2'b10 : 2'b00;
        b_queue.push_back(response);
      end

      awready = !aw_stall && ($urandom_range(1, 100) <= aw_ready_percent);
      wready  = ($urandom_range(1, 100) <= w_ready_percent);
      bvalid  = b_queue.size() != 0 && b_queue[0].ready_time <= cycle;
      bresp   = bvalid ? b_queue[0].response : 2'bxx;
    end
  end

  // ---------------------------------------------------------------------------
  // Record source
  // ---------------------------------------------------------------------------
  record_t offered         [        $];
  int      offered_per_beam[NUM_BEAMS];

  function automatic record_t random_record(input int beam);
    record_t value;
    value = {
      $urandom(), $urandom(), $urandom(), $urandom(), $urandom(), $urandom(), $urandom(), $urandom()
    };
    value.beam = 8'(beam);
    return value;
  endfunction

  task automatic offer(input record_t value);
    @(negedge clk);
    record_port.valid  = 1'b1;
    record_port.record = value;
    #1;
    if (record_port.ready !== 1'b1) fail("record.ready low outside reset");
    offered.push_back(value);
    offered_per_beam[value.beam]++;
    @(negedge clk);
    record_port.valid  = 1'b0;
    record_port.record = 'x;
  endtask

  // Back-to-back records, one per cycle
  task automatic offer_burst(input int number, input int first_beam);
    for (int i = 0; i < number; i++) begin
      record_t value;
      value = random_record((first_beam + i) % NUM_BEAMS);
      @(negedge clk);
      record_port.valid  = 1'b1;
      record_port.record = value;
      offered.push_back(value);
      offered_per_beam[value.beam]++;
    end
    @(negedge clk);
    record_port.valid = 1'b0;
  endtask

  // ---------------------------------------------------------------------------
  // Software side of the ring
  // ---------------------------------------------------------------------------
  record_t received              [        $];
  int      received_per_beam     [NUM_BEAMS];
  int      drops_reported        [NUM_BEAMS];
  int      consume_percent = 100;
  bit      consume_on = 1;
  bit      restarting = 0;

  always @(negedge clk) begin
    if (!reset && consume_on && !restarting && cfg_output.ring_entries != 0 &&
        ring_consumer != ring_producer &&
        $urandom_range(
            1, 100
        ) <= consume_percent) begin
      longint  address;
      record_t value;
      address = longint'(cfg_output.ring_base) + longint'(ring_consumer) * 32;
      value[127:0] = memory[address>>4];
      value[255:128] = memory[(address>>4)+1];
      received.push_back(value);
      received_per_beam[value.beam]++;
      drops_reported[value.beam] += value.drop_count;
      if (value.flags[RECORD_FLAG_DROPS] !== (value.drop_count != 0)) fail("DROPS flag");
      ring_consumer = (ring_consumer + 1 == cfg_output.ring_entries) ? 0 : ring_consumer + 1;
    end
  end

  // ---------------------------------------------------------------------------
  // Counters, log and interrupts
  // ---------------------------------------------------------------------------
  int         counts          [8] [NUM_BEAMS];
  log_event_t logged          [$];
  int         interrupts = 0;
  longint     interrupt_cycle [$];
  longint     completion_cycle[$];

  always @(posedge clk) begin
    if (!reset) begin
      if (count_port.valid) counts[count_port.counter][count_port.beam]++;
      if (log_port.valid && log_port.ready) logged.push_back(log_port.event_entry);
      if (interrupt_request) begin
        interrupts++;
        interrupt_cycle.push_back(cycle);
      end
      if (bvalid && bready) completion_cycle.push_back(cycle);
    end
  end

  always @(negedge clk) log_port.ready = reset ? 1'b0 : 1'($urandom_range(0, 1));

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------
  function automatic bit same_record(input record_t sent, input record_t seen);
    record_t a;
    record_t b;
    a = sent;
    b = seen;
    a.drop_count = '0;
    b.drop_count = '0;
    a.flags[RECORD_FLAG_DROPS] = 1'b0;
    b.flags[RECORD_FLAG_DROPS] = 1'b0;
    return a == b;
  endfunction

  task automatic clear_books();
    offered.delete();
    received.delete();
    logged.delete();
    interrupt_cycle.delete();
    completion_cycle.delete();
    interrupts = 0;
    for (int beam = 0; beam < NUM_BEAMS; beam++) begin
      offered_per_beam[beam] = 0;
      received_per_beam[beam] = 0;
      drops_reported[beam] = 0;
      for (int id = 0; id < 8; id++) counts[id][beam] = 0;
    end
  endtask

  task automatic start_ring(input int entries);
    @(negedge clk);
    restarting = 1;
    cfg_output.ring_entries = 32'h0;
    repeat (2) @(negedge clk);
    while (ring_producer != 0) @(negedge clk);
    ring_consumer = 32'h0;
    cfg_output.ring_base = RING_BASE;
    cfg_output.ring_entries = 32'(entries);
    restarting = 0;
    @(negedge clk);
  endtask

  task automatic drain(input int cycles = 300);
    repeat (cycles) @(negedge clk);
  endtask

  // Records written in offer order, a subsequence of what was offered
  task automatic check_order();
    int next = 0;
    foreach (received[i]) begin
      while (next < offered.size() && !same_record(offered[next], received[i])) next++;
      if (next == offered.size()) begin
        fail($sformatf("received record %0d not found in offer order", i));
        break;
      end
      next++;
    end
  endtask

  // Every drop is reported in the beam's later records; drained and flushed first
  task automatic check_drop_books(input bit with_errors);
    for (int beam = 0; beam < NUM_BEAMS; beam++) begin
      int dropped;
      dropped = offered_per_beam[beam] - received_per_beam[beam];
      if (!with_errors && drops_reported[beam] != dropped) begin
        fail($sformatf(
             "beam %0d: %0d drops reported, %0d dropped", beam, drops_reported[beam], dropped));
      end
      if (!with_errors && counts[WRITTEN][beam] != received_per_beam[beam]) begin
        fail($sformatf(
             "beam %0d: RECORDS_WRITTEN %0d, received %0d",
             beam,
             counts[WRITTEN][beam],
             received_per_beam[beam]
             ));
      end
      if (counts[RING_FULL][beam] + counts[FIFO_FULL][beam] + counts[DISABLED][beam] !=
          offered_per_beam[beam] - counts[WRITTEN][beam] - counts[WRITE_ERROR][beam]) begin
        fail($sformatf("beam %0d: drop counters do not add up", beam));
      end
    end
  endtask

  task automatic flush_beams();
    // One more record per beam, with room in the ring, carries what is left
    aw_ready_percent = 100;
    w_ready_percent  = 100;
    consume_percent  = 100;
    drain();
    for (int beam = 0; beam < NUM_BEAMS; beam++) begin
      offer(random_record(beam));
      drain(20);
    end
    drain();
  endtask

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------
  task automatic test_random_traffic();
    clear_books();
    start_ring(16);
    aw_ready_percent = 60;
    w_ready_percent = 70;
    b_latency_max = 20;
    consume_percent = 30;
    for (int i = 0; i < 600; i++) begin
      if ($urandom_range(0, 2) == 0) begin
        offer_burst($urandom_range(1, 12), $urandom_range(0, NUM_BEAMS - 1));
      end else begin
        drain($urandom_range(1, 20));
      end
    end
    flush_beams();
    check_order();
    check_drop_books(0);
    if (counts[RING_FULL].sum() == 0 || counts[FIFO_FULL].sum() == 0) begin
      fail("random traffic did not fill both the ring and the FIFO");
    end
    $display("random: %0d offered, %0d written, ring-full %0d, fifo-full %0d", offered.size(),
             received.size(), counts[RING_FULL].sum(), counts[FIFO_FULL].sum());
  endtask

  task automatic test_ring_full();
    int expected_drops[NUM_BEAMS];
    clear_books();
    b_latency_max = 0;
    start_ring(8);
    consume_on = 0;
    for (int i = 0; i < 12; i++) begin
      offer(random_record(i % NUM_BEAMS));
      drain(20);
      if (i >= 7) expected_drops[i%NUM_BEAMS]++;
    end
    if (ring_producer !== 32'd7) fail($sformatf("producer %0d with the ring full", ring_producer));
    for (int beam = 0; beam < NUM_BEAMS; beam++) begin
      if (counts[RING_FULL][beam] != expected_drops[beam]) fail("RING_FULL count per beam");
    end
    consume_on = 1;
    drain(50);
    for (int beam = 0; beam < NUM_BEAMS; beam++) begin
      offer(random_record(beam));
      drain(20);
    end
    for (int beam = 0; beam < NUM_BEAMS; beam++) begin
      record_t last;
      last = received[7+beam];
      if (last.beam != 8'(beam) || last.drop_count != 16'(expected_drops[beam]) ||
          last.flags[RECORD_FLAG_DROPS] != (expected_drops[beam] != 0)) begin
        fail($sformatf(
             "beam %0d: next record carries %0d drops, expected %0d",
             beam,
             last.drop_count,
             expected_drops[beam]
             ));
      end
    end
    check_order();
    check_drop_books(0);
  endtask

  task automatic test_fifo_full();
    int expected_drops[NUM_BEAMS];
    clear_books();
    start_ring(64);
    aw_stall = 1;
    offer_burst(25, 0);
    for (int i = 17; i < 25; i++) expected_drops[i%NUM_BEAMS]++;
    drain(10);
    for (int beam = 0; beam < NUM_BEAMS; beam++) begin
      if (counts[FIFO_FULL][beam] != expected_drops[beam]) begin
        fail($sformatf(
             "beam %0d: FIFO_FULL %0d, expected %0d",
             beam,
             counts[FIFO_FULL][beam],
             expected_drops[beam]
             ));
      end
    end
    aw_stall = 0;
    drain(200);
    if (received.size() != 17) fail($sformatf("%0d records written, expected 17", received.size()));
    for (int i = 0; i < 17 && i < received.size(); i++) begin
      int expected;
      expected = (i >= 1 && i <= NUM_BEAMS) ? expected_drops[i%NUM_BEAMS] : 0;
      if (received[i].drop_count != 16'(expected)) begin
        fail($sformatf(
             "record %0d carries %0d drops, expected %0d", i, received[i].drop_count, expected));
      end
    end
    check_order();
    check_drop_books(0);
  endtask

  task automatic test_disabled();
    clear_books();
    cfg_output.ring_entries = 0;
    drain(5);
    offer(random_record(1));
    offer(random_record(1));
    drain(10);
    if (counts[DISABLED][1] != 2) fail("DISABLED count");
    start_ring(8);
    offer(random_record(1));
    drain(30);
    if (received.size() != 1 || received[0].drop_count != 16'd2)
      fail("drops while off not carried");
  endtask

  task automatic test_coalescing();
    clear_books();
    start_ring(64);
    cfg_output.interrupt_coalesce_count  = 16'd4;
    cfg_output.interrupt_coalesce_cycles = 32'd0;
    for (int i = 0; i < 20; i++) begin
      offer(random_record(i % NUM_BEAMS));
      drain(5);
    end
    drain(100);
    if (interrupts != 5) fail($sformatf("%0d interrupts for 20 records by fours", interrupts));

    clear_books();
    cfg_output.interrupt_coalesce_count  = 16'd100;
    cfg_output.interrupt_coalesce_cycles = 32'd50;
    for (int i = 0; i < 3; i++) offer(random_record(i));
    drain(200);
    if (interrupts != 1) begin
      fail($sformatf("%0d interrupts for 3 records by time", interrupts));
    end else begin
      longint waited;
      waited = interrupt_cycle[0] - completion_cycle[0];
      if (waited < 50 || waited > 54) fail($sformatf("time interrupt after %0d cycles", waited));
    end
    cfg_output.interrupt_coalesce_count  = 16'd1;
    cfg_output.interrupt_coalesce_cycles = 32'd0;
  endtask

  task automatic test_write_error();
    clear_books();
    start_ring(16);
    error_slot = 3;
    for (int i = 0; i < 6; i++) begin
      offer(random_record(2));
      drain(10);
    end
    drain(50);
    error_slot = -1;
    if (counts[WRITE_ERROR][2] != 1 || counts[WRITTEN][2] != 5) fail("write error counts");
    if (ring_producer !== 32'd6) fail("producer stopped at the error");
    if (logged.size() != 1) begin
      fail($sformatf("%0d log entries", logged.size()));
    end else if (logged[0].unit != UNIT_DMA || logged[0].code != 8'h01 || logged[0].beam != 8'd2 ||
                 logged[0].info != {2'b10, 30'd3}) begin
      fail($sformatf("write error entry %p", logged[0]));
    end
  endtask

  task automatic test_reset_mid_traffic();
    clear_books();
    start_ring(32);
    aw_ready_percent = 50;
    b_latency_max = 30;
    fork
      offer_burst(20, 0);
      begin
        drain(12);
        reset = 1'b1;
      end
    join
    @(negedge clk);
    #1;
    if (record_port.ready !== 1'b0 || awvalid !== 1'b0 || wvalid !== 1'b0 || bready !== 1'b0) begin
      fail("ports open during reset");
    end
    ring_consumer = 32'h0;
    @(negedge clk);
    reset = 1'b0;
    clear_books();
    aw_ready_percent = 100;
    b_latency_max = 0;

    // A record offered in the first cycle after reset waits one cycle, because
    // the unit's reset follows the reset input by one cycle, and then goes to
    // entry 0 without drops
    record_port.valid = 1'b1;
    record_port.record = random_record(3);
    offered.push_back(record_port.record);
    offered_per_beam[3]++;
    #1;
    if (record_port.ready !== 1'b0) fail("record.ready high in the first cycle after reset");
    @(negedge clk);
    #1;
    if (record_port.ready !== 1'b1) fail("record.ready low in the second cycle after reset");
    @(negedge clk);
    record_port.valid = 1'b0;
    drain(30);
    if (received.size() != 1 || !same_record(
            offered[0], received[0]
        ) || received[0].drop_count != 0 || ring_producer !== 32'd1) begin
      fail("first record after reset");
    end
  endtask

  // ---------------------------------------------------------------------------
  // Main
  // ---------------------------------------------------------------------------
  initial begin
    reset = 1'b1;
    cfg_output = '0;
    cfg_output.interrupt_coalesce_count = 16'd1;
    ring_consumer = 32'h0;
    record_port.valid = 1'b0;
    awready = 1'b0;
    wready = 1'b0;
    bvalid = 1'b0;
    repeat (5) @(negedge clk);
    reset = 1'b0;

    test_ring_full();
    test_fifo_full();
    test_disabled();
    test_coalescing();
    test_write_error();
    test_random_traffic();
    test_reset_mid_traffic();

    if (errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED: %0d errors", errors);
      $fatal(1);
    end
  end

  // The case ends at 78 us
  initial begin
    #1ms;
    $display("TEST FAILED: watchdog");
    $fatal(1);
  end

endmodule
