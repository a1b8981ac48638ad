// =============================================================================
// tb_ecc_fifo.sv : queue wrapper against a FIFO in flops, and its checks
// =============================================================================

module tb_ecc_fifo;

  localparam int WIDTH = 24;
  localparam int DEPTH = 12;
  localparam int PHASES = 40;
  localparam int PHASE_CYCLES = 2000;
  localparam int COUNT_W = $clog2(DEPTH + 1);

  logic               clk = 1'b0;
  logic               reset;
  logic               in_valid;
  logic [  WIDTH-1:0] in_data;
  logic               out_ready;
  int                 errors = 0;

  // Reference FIFO in flops
  logic               reference_in_ready;
  logic               reference_out_valid;
  logic [  WIDTH-1:0] reference_out_data;
  logic [COUNT_W-1:0] reference_count;

  // Queue wrappers with one and with four granules
  logic               in_ready            [2];
  logic               out_valid           [2];
  logic [  WIDTH-1:0] out_data            [2];
  logic               out_error           [2];
  logic [COUNT_W-1:0] count               [2];
  logic               corrected           [2];
  logic               uncorrectable       [2];

  always #1 clk = ~clk;

  pmt_sync_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_reference (
      .clk      (clk),
      .reset    (reset),
      .in_valid (in_valid),
      .in_ready (reference_in_ready),
      .in_data  (in_data),
      .out_valid(reference_out_valid),
      .out_ready(out_ready),
      .out_data (reference_out_data),
      .count    (reference_count)
  );

  pmt_ecc_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_single (
      .clk          (clk),
      .reset        (reset),
      .in_valid     (in_valid),
      .in_ready     (in_ready[0]),
      .in_data      (in_data),
      .out_valid    (out_valid[0]),
      .out_ready    (out_ready),
      .out_data     (out_data[0]),
      .out_error    (out_error[0]),
      .count        (count[0]),
      .corrected    (corrected[0]),
      .uncorrectable(uncorrectable[0])
  );

  pmt_ecc_fifo #(
      .WIDTH   (WIDTH),
      .DEPTH   (DEPTH),
      .GRANULES(4)
  ) u_granules (
      .clk          (clk),
      .reset        (reset),
      .in_valid     (in_valid),
      .in_ready     (in_ready[1]),
      .in_data      (in_data),
      .out_valid    (out_valid[1]),
      .out_ready    (out_ready),
      .out_data     (out_data[1]),
      .out_error    (out_error[1]),
      .count        (count[1]),
      .corrected    (corrected[1]),
      .uncorrectable(uncorrectable[1])
  );

  // ---------------------------------------------------------------------------
  // Cycle-by-cycle comparison
  // ---------------------------------------------------------------------------
  // Outside the fault phase every wrapper must take, hold and give exactly
  // what the FIFO in flops does.
  bit comparing;

  always @(negedge clk) begin
    if (!reset && comparing) begin
      for (int queue = 0; queue < 2; queue++) begin
        if (in_ready[queue] !== reference_in_ready || out_valid[queue] !== reference_out_valid ||
            count[queue] !== reference_count ||
            (reference_out_valid && out_data[queue] !== reference_out_data) ||
            (out_valid[queue] && out_error[queue]) || corrected[queue] !== 1'b0 ||
            uncorrectable[queue] !== 1'b0) begin
          errors++;
          if (errors <= 5) begin
            $display("mismatch of queue %0d at %0t: valid %b/%b data %h/%h", queue, $time,
                     out_valid[queue], reference_out_valid, out_data[queue], reference_out_data);
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------
  task automatic traffic(input int push_percent, input int pop_percent, input int cycles);
    for (int cycle = 0; cycle < cycles; cycle++) begin
      @(negedge clk);
      in_valid  = $urandom_range(99) < push_percent;
      out_ready = $urandom_range(99) < pop_percent;
      in_data   = WIDTH'($urandom);
    end
  endtask

  // Fill with the output stalled, so that entries wait in the RAM, then place
  // one error in the word at the read pointer and drain
  task automatic fault(input int flips, input int queue_index);
    int seen_corrected;
    int seen_uncorrectable;
    int seen_error;
    @(negedge clk);
    out_ready = 1'b0;
    in_valid  = 1'b1;
    repeat (8) @(negedge clk);
    in_valid = 1'b0;
    repeat (2) @(negedge clk);
    if (queue_index == 0) begin
      for (int flip = 0; flip < flips; flip++) begin
        u_single.g_granule[0].u_ram.u_ram.storage[u_single.read_pointer][flip+3] ^= 1'b1;
      end
    end else begin
      for (int flip = 0; flip < flips; flip++) begin
        u_granules.g_granule[1].u_ram.u_ram.storage[u_granules.read_pointer][flip+1] ^= 1'b1;
      end
    end
    seen_corrected     = 0;
    seen_uncorrectable = 0;
    seen_error         = 0;
    out_ready          = 1'b1;
    repeat (12) begin
      @(negedge clk);
      seen_corrected += corrected[queue_index];
      seen_uncorrectable += uncorrectable[queue_index];
      seen_error += int'(out_valid[queue_index] && out_error[queue_index]);
    end
    if (flips == 1 && (seen_corrected != 1 || seen_uncorrectable != 0 || seen_error != 0)) begin
      $display("TEST FAILED: one flip in queue %0d gave %0d corrected, %0d uncorrectable",
               queue_index, seen_corrected, seen_uncorrectable);
      errors++;
    end
    if (flips == 2 && (seen_uncorrectable != 1 || seen_error != 1)) begin
      $display("TEST FAILED: two flips in queue %0d gave %0d uncorrectable, %0d marked",
               queue_index, seen_uncorrectable, seen_error);
      errors++;
    end
  endtask

  initial begin
    reset     = 1'b1;
    in_valid  = 1'b0;
    out_ready = 1'b0;
    in_data   = '0;
    comparing = 1'b1;
    repeat (3) @(negedge clk);
    reset = 1'b0;

    // Random rates, each held for a phase
    for (int phase = 0; phase < PHASES; phase++) begin
      traffic($urandom_range(100), $urandom_range(100), PHASE_CYCLES);
    end
    traffic(100, 100, PHASE_CYCLES);
    traffic(100, 50, PHASE_CYCLES);
    traffic(50, 100, PHASE_CYCLES);

    // Faults, each from an empty state
    for (int queue = 0; queue < 2; queue++) begin
      for (int flips = 1; flips <= 2; flips++) begin
        comparing = 1'b0;
        in_valid  = 1'b0;
        reset     = 1'b1;
        repeat (2) @(negedge clk);
        reset = 1'b0;
        fault(flips, queue);
      end
    end

    if (errors != 0) begin
      $display("TEST FAILED: %0d errors", errors);
      $fatal(1);
    end
    $display("TEST PASSED: %0d cycles compared", (PHASES + 3) * PHASE_CYCLES);
    $finish;
  end

endmodule
