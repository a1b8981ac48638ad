// =============================================================================
// tb_coi_dma.sv : coincidence output paced into the host ring
// =============================================================================
`timescale 1ns / 1ps

module tb_coi_dma;
  import pmt_pkg::*;

  // Counter ids and limits from the host ring and coincidence specifications
  localparam int WRITTEN = 0, RING_FULL = 1, FIFO_FULL = 2, DISABLED = 3, WRITE_ERROR = 4;
  localparam int COI_FORCED = 9;
  localparam int CLEAR_CYCLES = 2048;
  localparam int RECORD_FIFO = 16;
  localparam int CREDIT_WAIT = 1024;
  localparam int BEAM_BLOCK_GAP = 100;
  localparam logic [63:0] RING_BASE = 64'h0000_0040_0000_0000;

  logic                        clk = 1'b0;
  logic                        reset;
  cfg_output_t                 cfg_output;
  logic        [NUM_BEAMS-1:0] no_beams = '0;
  logic        [         31:0] ring_consumer;
  logic        [         31:0] ring_producer;
  logic                        interrupt_request;
  logic                        tvalid;
  logic        [         63:0] tdata;
  logic                        tlast;
  logic        [          1:0] log_dropped;

  logic        [         63:0] awaddr;
  logic        [          7:0] awlen;
  logic        [          2:0] awsize;
  logic        [          1:0] awburst;
  logic                        awvalid;
  logic                        awready;
  logic        [        127:0] wdata;
  logic        [         15:0] wstrb;
  logic                        wlast;
  logic                        wvalid;
  logic                        wready;
  logic        [          1:0] bresp;
  logic                        bvalid;
  logic                        bready;

  pmt_record_if record_in ();
  pmt_record_if records ();
  pmt_offer_if offer ();
  pmt_count_if coi_count ();
  pmt_count_if dma_count ();
  pmt_log_if coi_log ();
  pmt_log_if dma_log ();
  pmt_scrub_if coi_scrub ();

  always #5 clk = ~clk;

  pmt_coi u_coi (
      .clk                  (clk),
      .reset                (reset),
      .cfg_output           (cfg_output),
      .beam_lost            (no_beams),
      .beam_ahead           (no_beams),
      .record_in            (record_in),
      .offer                (offer),
      .record_out           (records),
      .m_axis_trigger_tvalid(tvalid),
      .m_axis_trigger_tready(1'b1),
      .m_axis_trigger_tdata (tdata),
      .m_axis_trigger_tlast (tlast),
      .count                (coi_count),
      .log                  (coi_log),
      .log_dropped          (log_dropped),
      .scrub                (coi_scrub)
  );

  pmt_dma u_dma (
      .clk               (clk),
      .reset             (reset),
      .cfg_output        (cfg_output),
      .ring_consumer     (ring_consumer),
      .ring_producer     (ring_producer),
      .interrupt_request (interrupt_request),
      .record            (records),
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
      .count             (dma_count),
      .log               (dma_log)
  );

  assign coi_log.ready  = 1'b1;
  assign dma_log.ready  = 1'b1;
  assign coi_scrub.tick = 1'b0;

  int errors = 0;

  task automatic fail(input string message);
    $display("ERROR at %0t: %s", $time, message);
    errors++;
  endtask

  // ---------------------------------------------------------------------------
  // Host memory
  // ---------------------------------------------------------------------------
  // AWREADY and WREADY are high unless the host is stalled, and every burst
  // gets OKAY 2 to 10 cycles after its last beat
  bit             host_stall = 0;
  logic   [127:0] memory         [longint];
  longint         aw_queue       [$];
  logic   [127:0] w_queue        [$];
  longint         b_queue        [$];
  longint         cycle = 0;
  bit             aw_taken;
  bit             w_taken;
  bit             b_taken;
  logic   [ 63:0] awaddr_taken;
  logic   [127:0] wdata_taken;

  always @(posedge clk) begin
    cycle++;
    aw_taken     = awvalid && awready;
    w_taken      = wvalid && wready;
    b_taken      = bvalid && bready;
    awaddr_taken = awaddr;
    wdata_taken  = wdata;
  end

  always @(negedge clk) begin
    if (reset) begin
      aw_queue.delete();
      w_queue.delete();
      b_queue.delete();
      awready = 1'b0;
      wready  = 1'b0;
      bvalid  = 1'b0;
    end else begin
      if (aw_taken) aw_queue.push_back(longint'(awaddr_taken));
      if (w_taken) w_queue.push_back(wdata_taken);
      if (b_taken) void'(b_queue.pop_front());
      aw_taken = 0;
      w_taken  = 0;
      b_taken  = 0;
      while (aw_queue.size() != 0 && w_queue.size() >= 2) begin
        longint address;
        address = aw_queue.pop_front();
        memory[address>>4] = w_queue.pop_front();
        memory[(address>>4)+1] = w_queue.pop_front();
        b_queue.push_back(cycle + $urandom_range(2, 10));
      end
      awready = !host_stall;
      wready  = !host_stall;
      bvalid  = b_queue.size() != 0 && b_queue[0] <= cycle;
      bresp   = 2'b00;
    end
  end

  // ---------------------------------------------------------------------------
  // Software side of the ring
  // ---------------------------------------------------------------------------
  bit      consume_on = 1;
  record_t received       [$];

  always @(negedge clk) begin
    if (!reset && consume_on && cfg_output.ring_entries != 0 && ring_consumer != ring_producer) begin
      longint  address;
      record_t value;
      address = longint'(cfg_output.ring_base) + longint'(ring_consumer) * 32;
      value[127:0] = memory[address>>4];
      value[255:128] = memory[(address>>4)+1];
      received.push_back(value);
      ring_consumer = (ring_consumer + 1 == cfg_output.ring_entries) ? 0 : ring_consumer + 1;
    end
  end

  // ---------------------------------------------------------------------------
  // Counters and trigger messages
  // ---------------------------------------------------------------------------
  int     dma_counts       [ 8][NUM_BEAMS];
  int     coi_counts       [12][NUM_BEAMS];
  longint first_drop_cycle;
  int     messages;
  longint message_cycle;

  always @(posedge clk) begin
    if (!reset) begin
      if (dma_count.valid) begin
        dma_counts[dma_count.counter][dma_count.beam]++;
        if (dma_count.counter == FIFO_FULL && first_drop_cycle < 0) first_drop_cycle = cycle;
      end
      if (coi_count.valid && coi_count.counter < 12)
        coi_counts[coi_count.counter][coi_count.beam]++;
      if (tvalid && tlast) begin
        messages++;
        message_cycle = cycle;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Clustering side
  // ---------------------------------------------------------------------------
  int      record_sequence[NUM_BEAMS];
  record_t sent           [        $];
  int      sent_per_beam  [NUM_BEAMS];

  task automatic idle_inputs();
    record_in.valid   = 1'b0;
    record_in.record  = '0;
    record_in.chain   = '0;
    offer.offer_valid = 1'b0;
    offer.offer       = '0;
    offer.mark_valid  = 1'b0;
    offer.mark        = '0;
    offer.block_done  = 1'b0;
    offer.done_beam   = '0;
    offer.done_block  = '0;
  endtask

  // A record of the block before, in an empty map cell, so it leaves
  // unchanged apart from its count of 0
  function automatic record_t make_record(input int beam, input int block, input int index,
                                          input bit triggered);
    record_t record;
    record = {
      $urandom(), $urandom(), $urandom(), $urandom(), $urandom(), $urandom(), $urandom(), $urandom()
    };
    record.peak_seq = seq_t'(32 * (block - 1) + index % 32);
    record.peak_trial = 16'($urandom_range(0, NUM_FINE_TRIALS - 1));
    record.width_index = 8'($urandom_range(0, NUM_BOX_WIDTHS - 1));
    record.beam = 8'(beam);
    record.flags = '0;
    record.flags[RECORD_FLAG_TRIGGERED] = triggered;
    record.coincidence_count = '0;
    record.drop_count = '0;
    record.record_sequence = 16'(record_sequence[beam]);
    record_sequence[beam]++;
    return record;
  endfunction

  // One beam-block with its records back to back, then its block_done
  task automatic beam_block(input int beam, input int block, input int number,
                            input bit last_triggered = 0);
    for (int i = 0; i < number; i++) begin
      record_t record;
      record = make_record(beam, block, i, last_triggered && i == number - 1);
      @(negedge clk);
      record_in.valid = 1'b1;
      record_in.record = record;
      record_in.chain = record.record_sequence;
      offer.offer_valid = record.flags[RECORD_FLAG_TRIGGERED];
      offer.offer = '{
          beam: beam_t'(beam),
          peak_seq: record.peak_seq,
          peak_trial: fine_trial_t'(record.peak_trial),
          width_index: width_index_t'(record.width_index),
          snr: record.snr
      };
      sent.push_back(record);
      sent_per_beam[beam]++;
    end
    @(negedge clk);
    record_in.valid   = 1'b0;
    offer.offer_valid = 1'b0;
    offer.block_done  = 1'b1;
    offer.done_beam   = beam_t'(beam);
    offer.done_block  = block_t'(block);
    @(negedge clk);
    offer.block_done = 1'b0;
  endtask

  // Every beam closes the block with the same number of records, the
  // beam-blocks spaced as clustering spaces them at the least
  task automatic close_block(input int block, input int number);
    for (int beam = 0; beam < NUM_BEAMS; beam++) begin
      beam_block(beam, block, number);
      repeat (BEAM_BLOCK_GAP) @(negedge clk);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Books
  // ---------------------------------------------------------------------------
  function automatic bit same_record(input record_t offered, input record_t seen);
    record_t expected;
    expected = offered;
    expected.drop_count = seen.drop_count;
    expected.flags[RECORD_FLAG_DROPS] = seen.drop_count != 0;
    if (!seen.flags[RECORD_FLAG_TRIGGERED]) expected.flags[RECORD_FLAG_TRIGGERED] = 1'b0;
    return expected == seen;
  endfunction

  task automatic clear_books();
    sent.delete();
    received.delete();
    first_drop_cycle = -1;
    messages = 0;
    for (int beam = 0; beam < NUM_BEAMS; beam++) begin
      sent_per_beam[beam] = 0;
      for (int id = 0; id < 8; id++) dma_counts[id][beam] = 0;
      for (int id = 0; id < 12; id++) coi_counts[id][beam] = 0;
    end
  endtask

  task automatic start_ring(input int entries);
    cfg_output.ring_entries = 32'h0;
    repeat (2) @(negedge clk);
    while (ring_producer != 0) @(negedge clk);
    ring_consumer = 32'h0;
    cfg_output.ring_entries = 32'(entries);
    @(negedge clk);
  endtask

  // Records written form a subsequence of those sent, each beam's drops
  // counted once and carried by its next written record
  task automatic check_books(input string phase, input bit flushed);
    int next = 0;
    int carried  [NUM_BEAMS];
    int written  [NUM_BEAMS];
    foreach (received[i]) begin
      while (next < sent.size() && !same_record(sent[next], received[i])) next++;
      if (next == sent.size()) begin
        fail($sformatf("%s: record %0d written out of order or changed", phase, i));
        break;
      end
      next++;
      carried[received[i].beam] += int'(received[i].drop_count);
      written[received[i].beam]++;
    end
    for (int beam = 0; beam < NUM_BEAMS; beam++) begin
      int dropped;
      dropped = dma_counts[RING_FULL][beam] + dma_counts[FIFO_FULL][beam] +
          dma_counts[DISABLED][beam];
      if (dma_counts[WRITTEN][beam] != written[beam]) begin
        fail($sformatf(
             "%s: beam %0d RECORDS_WRITTEN %0d, %0d in the ring",
             phase,
             beam,
             dma_counts[WRITTEN][beam],
             written[beam]
             ));
      end
      if (written[beam] + dropped != sent_per_beam[beam]) begin
        fail($sformatf(
             "%s: beam %0d sent %0d, written %0d, dropped %0d",
             phase,
             beam,
             sent_per_beam[beam],
             written[beam],
             dropped
             ));
      end
      if (flushed && carried[beam] != dropped) begin
        fail($sformatf(
             "%s: beam %0d carries %0d drops, %0d counted", phase, beam, carried[beam], dropped));
      end
    end
    $display("%s: %0d sent, %0d written, ring-full %0d, fifo-full %0d", phase, sent.size(),
             received.size(), dma_counts[RING_FULL].sum(), dma_counts[FIFO_FULL].sum());
  endtask

  // One record per beam carries the drops left over
  task automatic flush(input int block);
    host_stall = 0;
    consume_on = 1;
    repeat (1000) @(negedge clk);
    close_block(block, 1);
    repeat (300) @(negedge clk);
  endtask

  // ---------------------------------------------------------------------------
  // Phases
  // ---------------------------------------------------------------------------
  // Every beam closes 16 clusters in one block, so four times the record FIFO
  // leaves the unit at once while the host takes every write
  task automatic block_burst();
    clear_books();
    close_block(10, 16);
    repeat (400) @(negedge clk);
    check_books("burst", 0);
    if (received.size() != sent.size()) begin
      fail($sformatf("burst: %0d of %0d records written", received.size(), sent.size()));
    end
    foreach (received[i]) begin
      if (received[i].drop_count != 0) fail($sformatf("burst: record %0d carries drops", i));
    end
  endtask

  // AWREADY and WREADY low for a long time: the first burst waits in the
  // write path, the record FIFO fills, and each later record waits for its
  // credit before it goes and is dropped. The last one still triggers.
  task automatic host_stalled();
    int     number = 6;
    longint stall_cycle;
    clear_books();
    host_stall  = 1;
    stall_cycle = cycle;
    for (int beam = 0; beam < NUM_BEAMS; beam++) begin
      beam_block(beam, 20, number, beam == NUM_BEAMS - 1);
    end
    repeat (8 * CREDIT_WAIT) @(negedge clk);
    if (messages != 1) fail($sformatf("stall: %0d trigger messages, expected 1", messages));
    if (first_drop_cycle - stall_cycle < CREDIT_WAIT) begin
      fail($sformatf("stall: first drop %0d cycles into the stall", first_drop_cycle - stall_cycle
           ));
    end
    if (dma_counts[FIFO_FULL].sum() != NUM_BEAMS * number - RECORD_FIFO - 1) begin
      fail($sformatf(
           "stall: %0d FIFO_FULL drops, expected %0d",
           dma_counts[FIFO_FULL].sum(),
           NUM_BEAMS * number - RECORD_FIFO - 1
           ));
    end
    flush(21);
    check_books("stall", 1);
  endtask

  // The host stalls while three beams keep closing blocks and the fourth is
  // silent: the queues of the unit run short of room, blocks are forced,
  // records leave without credit and are dropped, and the search is never
  // held
  task automatic queue_short();
    clear_books();
    host_stall = 1;
    for (int block = 30; block < 36; block++) begin
      for (int beam = 0; beam < NUM_BEAMS - 1; beam++) begin
        beam_block(beam, block, 18);
        repeat (BEAM_BLOCK_GAP) @(negedge clk);
      end
    end
    repeat (300) @(negedge clk);
    if (dma_counts[FIFO_FULL].sum() == 0) fail("queue short: no FIFO_FULL drops");
    if (coi_counts[COI_FORCED].sum() == 0) fail("queue short: no forced decisions");
    flush(36);
    check_books("queue short", 1);
  endtask

  // A full ring drops at its head one record per cycle and never holds the
  // unit, so no record is dropped as FIFO_FULL
  task automatic ring_full();
    clear_books();
    start_ring(8);
    consume_on = 0;
    close_block(40, 8);
    repeat (300) @(negedge clk);
    if (dma_counts[RING_FULL].sum() != NUM_BEAMS * 8 - 7 || dma_counts[FIFO_FULL].sum() != 0) begin
      fail($sformatf(
           "ring full: ring-full %0d and fifo-full %0d, expected %0d and 0",
           dma_counts[RING_FULL].sum(),
           dma_counts[FIFO_FULL].sum(),
           NUM_BEAMS * 8 - 7
           ));
    end
    flush(41);
    check_books("ring full", 1);
  endtask

  // ---------------------------------------------------------------------------
  // Main
  // ---------------------------------------------------------------------------
  initial begin
    cfg_output                          = '0;
    cfg_output.veto_beams               = 8'd2;
    cfg_output.decide_deadline          = 32'h0010_0000;
    cfg_output.trial_shift              = 4'd4;
    cfg_output.ring_base                = RING_BASE;
    cfg_output.ring_entries             = 32'd4096;
    cfg_output.interrupt_coalesce_count = 16'd1;
    ring_consumer                       = 32'h0;
    for (int beam = 0; beam < NUM_BEAMS; beam++) record_sequence[beam] = 0;
    idle_inputs();
    reset = 1'b1;
    repeat (5) @(negedge clk);
    reset = 1'b0;
    repeat (CLEAR_CYCLES + 10) @(negedge clk);

    block_burst();
    host_stalled();
    queue_short();
    ring_full();

    if (errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED: %0d errors", errors);
      $fatal(1);
    end
  end

  initial begin
    repeat (200000) @(posedge clk);
    $display("TEST FAILED: watchdog");
    $fatal(1);
  end

endmodule
