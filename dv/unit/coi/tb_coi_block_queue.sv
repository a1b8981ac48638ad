// =============================================================================
// tb_coi_block_queue.sv : beam-block queue order, room and scrubbing
// =============================================================================
`timescale 1ns / 1ps

module tb_coi_block_queue;
  import pmt_pkg::*;
  import pmt_coi_pkg::*;

  localparam int DEPTH = GROUP_DEPTH;
  localparam int COUNT_W = $clog2(DEPTH + 1);
  localparam int CYCLES = 40000;

  logic                       clk = 1'b0;
  logic                       reset;
  logic                       clear_valid;
  map_address_t               clear_address;
  logic                       in_valid;
  logic                       in_ready;
  group_t                     in_data;
  logic                       out_valid;
  logic                       out_ready;
  group_t                     out_data;
  logic                       out_damaged;
  logic         [COUNT_W-1:0] count;
  logic                       scrub_tick;
  logic                       ecc_corrected;
  logic                       ecc_uncorrectable;

  always #5 clk = ~clk;

  pmt_coi_block_queue #(
      .DEPTH(DEPTH)
  ) dut (
      .clk              (clk),
      .reset            (reset),
      .clear_valid      (clear_valid),
      .clear_address    (clear_address),
      .in_valid         (in_valid),
      .in_ready         (in_ready),
      .in_data          (in_data),
      .out_valid        (out_valid),
      .out_ready        (out_ready),
      .out_data         (out_data),
      .out_damaged      (out_damaged),
      .count            (count),
      .scrub_tick       (scrub_tick),
      .ecc_corrected    (ecc_corrected),
      .ecc_uncorrectable(ecc_uncorrectable)
  );

  int errors = 0;

  task automatic fail(input string message);
    if (errors < 20) $display("ERROR at %0t: %s", $time, message);
    errors++;
  endtask

  // ---------------------------------------------------------------------------
  // Reference queue
  // ---------------------------------------------------------------------------
  group_t expected        [$];
  int     pushes = 0;
  int     pops = 0;
  int     full_cycles = 0;
  int     ram_cycles = 0;

  always @(posedge clk) begin
    if (!reset && !clear_valid) begin
      if (out_valid !== (expected.size() != 0)) fail("head valid does not match the queue");
      if (int'(count) != expected.size()) begin
        fail($sformatf("count %0d, expected %0d", count, expected.size()));
      end
      if (in_ready !== (expected.size() < DEPTH)) fail("room does not match the queue");
      if (out_damaged) fail("damaged head without an injected error");
      if (ecc_corrected || ecc_uncorrectable) fail("ECC report without an injected error");
      if (out_valid && out_ready) begin
        if (out_data !== expected[0])
          fail($sformatf("head %h, expected %h", out_data, expected[0]));
        void'(expected.pop_front());
        pops++;
      end
      if (in_valid && in_ready) begin
        expected.push_back(in_data);
        pushes++;
      end
      if (expected.size() == DEPTH) full_cycles++;
      if (dut.ram_count != 0) ram_cycles++;
    end
  end

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------
  // Push and pop rates change every 2,000 cycles, so that the queue runs
  // empty, half full and full.
  int push_percent;
  int pop_percent;

  initial begin
    reset         = 1'b1;
    clear_valid   = 1'b0;
    clear_address = '0;
    in_valid      = 1'b0;
    in_data       = '0;
    out_ready     = 1'b0;
    scrub_tick    = 1'b0;
    repeat (4) @(negedge clk);
    reset       = 1'b0;
    clear_valid = 1'b1;
    for (int a = 0; a < DEPTH; a++) begin
      clear_address = map_address_t'(a);
      @(negedge clk);
    end
    clear_valid = 1'b0;

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      if (cycle % 2000 == 0) begin
        push_percent = $urandom_range(10, 90);
        pop_percent  = $urandom_range(10, 90);
      end
      in_valid = $urandom_range(99) < push_percent;
      in_data = '{
          beam: beam_t'($urandom),
          block: block_t'($urandom),
          records: GROUP_RECORDS_W'($urandom),
          stamp: $urandom
      };
      out_ready = $urandom_range(99) < pop_percent;
      scrub_tick = $urandom_range(99) < 20;
      @(negedge clk);
    end

    $display("%0d pushes, %0d pops, %0d cycles full, %0d cycles with RAM entries", pushes, pops,
             full_cycles, ram_cycles);
    if (full_cycles == 0 || ram_cycles == 0) fail("the queue never filled");
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED with %0d errors", errors);
    $finish;
  end

  // Cycle watchdog
  initial begin
    repeat (CYCLES + 1000) @(posedge clk);
    $display("TEST FAILED: watchdog");
    $finish;
  end

endmodule
