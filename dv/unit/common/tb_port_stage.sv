// =============================================================================
// tb_port_stage.sv : port stages against FIFOs in flops
// =============================================================================

module tb_port_stage;

  localparam int WIDTH = 24;
  localparam int PHASES = 40;
  localparam int PHASE_CYCLES = 2000;

  logic             clk = 1'b0;
  logic             reset;
  logic             in_valid;
  logic [WIDTH-1:0] in_data;
  logic             out_ready;
  int               errors = 0;
  int               taken = 0;

  always #1 clk = ~clk;

  // ---------------------------------------------------------------------------
  // References and stages under test
  // ---------------------------------------------------------------------------
  logic             reference_in_ready;
  logic             reference_out_valid;
  logic [WIDTH-1:0] reference_out_data;

  pmt_sync_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(2)
  ) u_reference (
      .clk      (clk),
      .reset    (reset),
      .in_valid (in_valid),
      .in_ready (reference_in_ready),
      .in_data  (in_data),
      .out_valid(reference_out_valid),
      .out_ready(out_ready),
      .out_data (reference_out_data),
      /* verilator lint_off PINCONNECTEMPTY */
      .count    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  logic             stage_in_ready;
  logic             stage_out_valid;
  logic [WIDTH-1:0] stage_out_data;
  logic             input_in_ready;
  logic             input_out_valid;
  logic [WIDTH-1:0] input_out_data;
  logic             single_in_ready;
  logic             single_out_valid;
  logic [WIDTH-1:0] single_out_data;
  logic             single_reference_in_ready;
  logic             single_reference_out_valid;
  logic [WIDTH-1:0] single_reference_out_data;

  pmt_sync_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(1)
  ) u_single_reference (
      .clk      (clk),
      .reset    (reset),
      .in_valid (in_valid),
      .in_ready (single_reference_in_ready),
      .in_data  (in_data),
      .out_valid(single_reference_out_valid),
      .out_ready(out_ready),
      .out_data (single_reference_out_data),
      /* verilator lint_off PINCONNECTEMPTY */
      .count    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  pmt_port_stage #(
      .WIDTH(WIDTH),
      .SPARE(1'b0)
  ) u_single (
      .clk      (clk),
      .reset    (reset),
      .in_valid (in_valid),
      .in_ready (single_in_ready),
      .in_data  (in_data),
      .out_valid(single_out_valid),
      .out_ready(out_ready),
      .out_data (single_out_data)
  );

  pmt_port_stage #(
      .WIDTH(WIDTH)
  ) u_stage (
      .clk      (clk),
      .reset    (reset),
      .in_valid (in_valid),
      .in_ready (stage_in_ready),
      .in_data  (in_data),
      .out_valid(stage_out_valid),
      .out_ready(out_ready),
      .out_data (stage_out_data)
  );

  pmt_input_stage #(
      .WIDTH(WIDTH)
  ) u_input (
      .clk      (clk),
      .reset    (reset),
      .in_valid (in_valid),
      .in_ready (input_in_ready),
      .in_data  (in_data),
      .out_valid(input_out_valid),
      .out_ready(out_ready),
      .out_data (input_out_data)
  );

  // ---------------------------------------------------------------------------
  // Cycle-by-cycle comparison
  // ---------------------------------------------------------------------------
  task automatic mismatch(input string name);
    errors++;
    if (errors <= 5) begin
      $display("mismatch of %s at %0t", name, $time);
    end
  endtask

  // The input stage refuses the first cycle after reset, as a unit port must,
  // so the stimulus offers nothing in that cycle
  logic after_reset;

  always @(posedge clk) begin
    after_reset <= reset;
  end

  always @(negedge clk) begin
    if (!reset) begin
      if (stage_in_ready !== reference_in_ready || stage_out_valid !== reference_out_valid ||
          (reference_out_valid && stage_out_data !== reference_out_data)) begin
        mismatch("port stage");
      end
      if (input_in_ready !== (reference_in_ready && !after_reset) ||
          input_out_valid !== reference_out_valid ||
          (reference_out_valid && input_out_data !== reference_out_data)) begin
        mismatch("input stage");
      end
      if (single_in_ready !== single_reference_in_ready ||
          single_out_valid !== single_reference_out_valid ||
          (single_reference_out_valid && single_out_data !== single_reference_out_data)) begin
        mismatch("port stage without spare");
      end
      taken += int'(out_ready && reference_out_valid);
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

  initial begin
    reset     = 1'b1;
    in_valid  = 1'b0;
    out_ready = 1'b0;
    in_data   = '0;
    repeat (3) @(negedge clk);
    reset = 1'b0;
    in_valid = 1'b0;

    // Random rates, each held for a phase, with a reset in traffic between
    for (int phase = 0; phase < PHASES; phase++) begin
      traffic($urandom_range(100), $urandom_range(100), PHASE_CYCLES);
      if (phase % 8 == 7) begin
        reset = 1'b1;
        traffic(50, 50, 2);
        reset    = 1'b0;
        in_valid = 1'b0;
      end
    end
    traffic(100, 100, PHASE_CYCLES);
    traffic(100, 50, PHASE_CYCLES);
    traffic(50, 100, PHASE_CYCLES);

    if (taken < PHASES * PHASE_CYCLES / 10) begin
      $display("TEST FAILED: only %0d entries taken", taken);
      errors++;
    end
    if (errors != 0) begin
      $display("TEST FAILED: %0d errors", errors);
      $fatal(1);
    end
    $display("TEST PASSED: %0d entries taken", taken);
    $finish;
  end

endmodule
