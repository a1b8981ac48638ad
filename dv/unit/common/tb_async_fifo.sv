// =============================================================================
// tb_async_fifo.sv : async FIFO across resets of each domain
// =============================================================================
`timescale 1ns / 1ps

module tb_async_fifo;

  localparam int WIDTH = 32;

  logic               wr_clk = 1'b0;
  logic               rd_clk = 1'b0;
  logic               wr_reset;
  logic               rd_reset;
  logic               wr_valid;
  logic               wr_ready;
  logic   [WIDTH-1:0] wr_data;
  logic               wr_in_reset;
  logic               rd_valid;
  logic               rd_ready;
  logic   [WIDTH-1:0] rd_data;
  logic               rd_in_reset;

  int                 errors = 0;
  int                 received = 0;
  int                 first_after_reset = 0;
  longint             written = 0;
  longint             last_seen = -1;

  always #1.28 wr_clk = ~wr_clk;
  always #1.25 rd_clk = ~rd_clk;

  pmt_async_fifo #(
      .WIDTH     (WIDTH),
      .DEPTH_LOG2(4)
  ) dut (
      .wr_clk     (wr_clk),
      .wr_reset   (wr_reset),
      .wr_valid   (wr_valid),
      .wr_ready   (wr_ready),
      .wr_data    (wr_data),
      .wr_in_reset(wr_in_reset),
      .rd_clk     (rd_clk),
      .rd_reset   (rd_reset),
      .rd_valid   (rd_valid),
      .rd_ready   (rd_ready),
      .rd_data    (rd_data),
      .rd_in_reset(rd_in_reset)
  );

  // Writer: a counter, valid most cycles and always as reset ends
  logic was_in_reset;

  always @(posedge wr_clk) begin
    was_in_reset <= wr_in_reset;
    if (wr_valid && wr_ready) begin
      written <= written + 1;
      if (was_in_reset) first_after_reset++;
    end
    wr_valid <= wr_in_reset || ($urandom_range(9) != 0);
  end
  assign wr_data = WIDTH'(written);

  // Reader: every word is newer than the last one and was written
  always @(posedge rd_clk) begin
    rd_ready <= ($urandom_range(7) != 0);
    if (rd_valid && rd_ready) begin
      if (longint'(rd_data) <= last_seen || longint'(rd_data) >= written) begin
        $display("%t: read %0d after %0d with %0d written", $time, rd_data, last_seen, written);
        errors++;
      end
      last_seen = longint'(rd_data);
      received++;
    end
  end

  // ---------------------------------------------------------------------------
  // Ready bound
  // ---------------------------------------------------------------------------
  // Cycle 1 is the first write clock cycle after the last reset ends, and
  // resets held for four cycles or more are held to the limit
  localparam int READY_LIMIT = 14;

  logic write_reset_seen = 1'b0;
  logic read_reset_seen = 1'b0;
  bit long_reset;
  bit waiting_ready = 1'b0;
  int ready_cycle;
  int latest_ready = 0;
  int earliest_ready = 1000;
  bit timing_write_side;
  int latest_by_side[2] = '{0, 0};
  int earliest_by_side[2] = '{1000, 1000};
  int resets_timed = 0;
  int late_resets = 0;

  always @(posedge wr_clk) begin
    write_reset_seen <= wr_reset;
    read_reset_seen  <= rd_reset;
    if ((write_reset_seen && !wr_reset) || (read_reset_seen && !rd_reset)) begin
      timing_write_side = write_reset_seen;
      waiting_ready = 1'b1;
      ready_cycle = 0;
    end
    if (waiting_ready && !wr_reset && !rd_reset) begin
      ready_cycle++;
      if (wr_ready) begin
        waiting_ready = 1'b0;
        if (long_reset) begin
          resets_timed++;
          if (ready_cycle > latest_ready) latest_ready = ready_cycle;
          if (ready_cycle < earliest_ready) earliest_ready = ready_cycle;
          if (ready_cycle > latest_by_side[timing_write_side])
            latest_by_side[timing_write_side] = ready_cycle;
          if (ready_cycle < earliest_by_side[timing_write_side])
            earliest_by_side[timing_write_side] = ready_cycle;
          if (ready_cycle > READY_LIMIT) begin
            if (late_resets < 10)
              $display("%t: ready again only in cycle %0d after a reset", $time, ready_cycle);
            late_resets++;
            errors++;
          end
        end
      end
    end
  end

  // The same in read clock cycles
  logic write_reset_seen_read = 1'b0;
  logic read_reset_seen_read = 1'b0;
  bit   waiting_ready_read = 1'b0;
  int   ready_cycle_read;
  int   latest_ready_read = 0;

  always @(posedge rd_clk) begin
    write_reset_seen_read <= wr_reset;
    read_reset_seen_read  <= rd_reset;
    if ((write_reset_seen_read && !wr_reset) || (read_reset_seen_read && !rd_reset)) begin
      waiting_ready_read = 1'b1;
      ready_cycle_read   = 0;
    end
    if (waiting_ready_read && !wr_reset && !rd_reset) begin
      ready_cycle_read++;
      if (wr_ready) begin
        waiting_ready_read = 1'b0;
        if (long_reset && ready_cycle_read > latest_ready_read)
          latest_ready_read = ready_cycle_read;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Status skew
  // ---------------------------------------------------------------------------
  // One bit of the read phase is delayed on its way into the write side
  // synchronizer, by at most the 2,500 ps that the constraints allow for each
  // bit of the group. The delay is a force from here, so the product keeps
  // no switch for it.
  realtime status_skew = 0.0;
  int      skewed_index = 0;
  logic    skewed_bit;

  always @(dut.read_phase) skewed_bit <= #(status_skew) dut.read_phase[skewed_index];

  task automatic skew_status(input bit enable);
    if (!enable) release dut.u_read_phase_sync.d;
    else if (skewed_index == 0) force dut.u_read_phase_sync.d = {dut.read_phase[1], skewed_bit};
    else force dut.u_read_phase_sync.d = {skewed_bit, dut.read_phase[0]};
  endtask

  // ---------------------------------------------------------------------------
  // Power-up values
  // ---------------------------------------------------------------------------
  // Every flop of the handshake takes the bits of one pattern, and the
  // synchronizers and pointers take random values
  localparam int HANDSHAKE_BITS = 6;
  localparam int POWER_UP_ROUNDS = 16;

  task automatic deposit_power_up(input logic [HANDSHAKE_BITS-1:0] pattern);
    dut.write_phase = pattern[1:0];
    dut.read_phase = pattern[3:2];
    dut.write_reset_last = pattern[4];
    dut.far_seen = pattern[5];
    dut.u_read_phase_sync.stage[0] = 2'($urandom);
    dut.u_read_phase_sync.stage[1] = 2'($urandom);
    dut.u_write_phase_sync.stage[0] = 2'($urandom);
    dut.u_write_phase_sync.stage[1] = 2'($urandom);
    dut.write_binary = 5'($urandom);
    dut.write_gray = 5'($urandom);
    dut.read_binary = 5'($urandom);
    dut.read_gray = 5'($urandom);
    dut.u_read_pointer_sync.stage[0] = 5'($urandom);
    dut.u_read_pointer_sync.stage[1] = 5'($urandom);
    dut.u_write_pointer_sync.stage[0] = 5'($urandom);
    dut.u_write_pointer_sync.stage[1] = 5'($urandom);
  endtask

  // Both resets from the pattern's power-up, each held for 5 to 20 read
  // clock cycles of time and released on its own clock
  task automatic power_up(input logic [HANDSHAKE_BITS-1:0] pattern);
    int write_hold;
    int read_hold;
    #($urandom_range(0, 2559) * 1ps);
    write_hold = $urandom_range(5, 20);
    read_hold  = $urandom_range(5, 20);
    long_reset = 1'b1;
    wr_reset   = 1'b1;
    rd_reset   = 1'b1;
    deposit_power_up(pattern);
    fork
      begin
        #(write_hold * 2.5ns);
        @(posedge wr_clk);
        wr_reset <= 1'b0;
      end
      begin
        #(read_hold * 2.5ns);
        @(posedge rd_clk);
        rd_reset <= 1'b0;
      end
    join
    repeat (40) @(posedge wr_clk);
  endtask

  task automatic pulse_reset(input bit write_side, input int cycles);
    long_reset = cycles >= 4;
    if (write_side) begin
      @(posedge wr_clk);
      wr_reset <= 1'b1;
      repeat (cycles) @(posedge wr_clk);
      wr_reset <= 1'b0;
    end else begin
      @(posedge rd_clk);
      rd_reset <= 1'b1;
      repeat (cycles) @(posedge rd_clk);
      rd_reset <= 1'b0;
    end
  endtask

  // Both sides reset in mid-traffic, each from its own random time and for
  // its own number of cycles, so that the two resets overlap by any amount
  // and end in either order
  task automatic overlap_resets(input int shortest, input int longest);
    int write_cycles;
    int read_cycles;
    write_cycles = $urandom_range(shortest, longest);
    read_cycles  = $urandom_range(shortest, longest);
    long_reset   = write_cycles >= 5 && read_cycles >= 5;
    fork
      begin
        #($urandom_range(0, 12_000) * 1ps);
        @(posedge wr_clk);
        wr_reset <= 1'b1;
        repeat (write_cycles) @(posedge wr_clk);
        wr_reset <= 1'b0;
      end
      begin
        #($urandom_range(0, 12_000) * 1ps);
        @(posedge rd_clk);
        rd_reset <= 1'b1;
        repeat (read_cycles) @(posedge rd_clk);
        rd_reset <= 1'b0;
      end
    join
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  localparam int SKEW_RESETS = 100;
  localparam int OVERLAP_RESETS = 400;

  initial begin
    wr_reset = 1'b1;
    rd_reset = 1'b1;
    rd_ready = 1'b0;
    repeat (5) @(posedge rd_clk);
    wr_reset = 1'b0;
    rd_reset = 1'b0;

    // Random resets of either side
    for (int round = 0; round < 40; round++) begin
      repeat ($urandom_range(20, 200)) @(posedge rd_clk);
      pulse_reset(round % 2 == 0, $urandom_range(1, 6));
    end
    repeat (400) @(posedge rd_clk);
    if (received < 2000 || first_after_reset < 40 || resets_timed < 10) begin
      $display("only %0d words, %0d first-cycle writes and %0d timed resets", received,
               first_after_reset, resets_timed);
      errors++;
    end
    $display("ready again in cycles %0d to %0d after a write reset, %0d to %0d after a read reset",
             earliest_by_side[1], latest_by_side[1], earliest_by_side[0], latest_by_side[0]);
    $display("ready again by read clock cycle %0d", latest_ready_read);

    // Read resets with one phase bit late, by 600 ps and by the full 2,500 ps
    for (int bit_index = 0; bit_index < 2; bit_index++) begin
      late_resets  = 0;
      latest_ready = 0;
      skewed_index = bit_index;
      status_skew  = bit_index == 0 ? 0.6ns : 2.5ns;
      skew_status(1'b1);
      for (int round = 0; round < SKEW_RESETS; round++) begin
        repeat ($urandom_range(30, 60)) @(posedge rd_clk);
        #($urandom_range(0, 2499) * 1ps);
        pulse_reset(1'b0, 5);
      end
      repeat (40) @(posedge rd_clk);
      skew_status(1'b0);
      $display("phase bit %0d late by %0.1f ns: %0d of %0d read resets late, ready by cycle %0d",
               bit_index, status_skew, late_resets, SKEW_RESETS, latest_ready);
    end

    // Overlapping resets of both sides, long enough for the bound and short
    late_resets  = 0;
    latest_ready = 0;
    for (int round = 0; round < OVERLAP_RESETS; round++) begin
      repeat ($urandom_range(10, 40)) @(posedge rd_clk);
      overlap_resets(round % 2 == 0 ? 5 : 1, round % 2 == 0 ? 20 : 6);
    end
    repeat (40) @(posedge rd_clk);
    $display("overlapping resets: %0d of %0d late, ready by cycle %0d", late_resets,
             OVERLAP_RESETS / 2, latest_ready);

    // Power-up from every pattern of the handshake flops
    late_resets  = 0;
    latest_ready = 0;
    for (int round = 0; round < POWER_UP_ROUNDS; round++) begin
      for (int pattern = 0; pattern < (1 << HANDSHAKE_BITS); pattern++) begin
        power_up(HANDSHAKE_BITS'(pattern));
      end
    end
    $display("power-up: %0d of %0d late, ready by cycle %0d", late_resets,
             POWER_UP_ROUNDS << HANDSHAKE_BITS, latest_ready);

    if (errors != 0) begin
      $display("TEST FAILED: %0d errors", errors);
      $fatal(1);
    end
    $display(
        "TEST PASSED: %0d words across 40 resets, %0d skewed resets, %0d overlapping resets and %0d power-ups",
        received, 2 * SKEW_RESETS, OVERLAP_RESETS, POWER_UP_ROUNDS << HANDSHAKE_BITS);
    $finish;
  end

  initial begin
    #600000;
    $display("TEST FAILED: watchdog");
    $fatal(1);
  end

endmodule
