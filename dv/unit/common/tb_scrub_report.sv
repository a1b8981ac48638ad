// =============================================================================
// tb_scrub_report.sv : simultaneous ECC reports summed in their cycle
// =============================================================================

module tb_scrub_report;

  localparam int SOURCES = 8;

  logic                                clk = 1'b0;
  logic                                reset;
  logic                  [SOURCES-1:0] corrected_in;
  logic                  [SOURCES-1:0] uncorrectable_in;
  pmt_pkg::scrub_count_t               corrected;
  pmt_pkg::scrub_count_t               uncorrectable;
  int                                  errors = 0;
  int                                  corrected_sent = 0;
  int                                  uncorrectable_sent = 0;
  int                                  corrected_seen = 0;
  int                                  uncorrectable_seen = 0;

  always #5 clk = ~clk;

  pmt_scrub_report #(
      .SOURCES(SOURCES)
  ) dut (
      .clk             (clk),
      .reset           (reset),
      .corrected_in    (corrected_in),
      .uncorrectable_in(uncorrectable_in),
      .corrected       (corrected),
      .uncorrectable   (uncorrectable)
  );

  // Each cycle's reports appear as one sum in the next cycle
  always @(posedge clk) begin
    if (!reset) begin
      corrected_seen += int'(corrected);
      uncorrectable_seen += int'(uncorrectable);
      if (int'(corrected) != $countones(
              $past(corrected_in)
          ) || int'(uncorrectable) != $countones(
              $past(uncorrectable_in)
          )) begin
        $display("ERROR at %0t: sums %0d and %0d", $time, corrected, uncorrectable);
        errors++;
      end
    end
  end

  // Bursts of reports from every RAM in one cycle, as a scrub tick with
  // errors everywhere gives, at one tick every SOURCES cycles
  task automatic burst(input int ticks);
    for (int t = 0; t < ticks; t++) begin
      @(negedge clk);
      corrected_in     = SOURCES'($urandom());
      uncorrectable_in = SOURCES'($urandom()) & ~corrected_in;
      corrected_sent += $countones(corrected_in);
      uncorrectable_sent += $countones(uncorrectable_in);
      @(negedge clk);
      corrected_in     = '0;
      uncorrectable_in = '0;
      repeat (SOURCES - 2) @(negedge clk);
    end
  endtask

  initial begin
    reset            = 1'b1;
    corrected_in     = '0;
    uncorrectable_in = '0;
    repeat (3) @(negedge clk);
    reset = 1'b0;

    burst(200);

    // Every RAM reporting in the same cycles, back to back
    for (int t = 0; t < 20; t++) begin
      @(negedge clk);
      corrected_in = '1;
      corrected_sent += SOURCES;
    end
    @(negedge clk);
    corrected_in = '0;
    repeat (SOURCES * 24) @(negedge clk);

    if (corrected_seen != corrected_sent || uncorrectable_seen != uncorrectable_sent || errors != 0) begin
      $display("TEST FAILED: corrections %0d of %0d, detections %0d of %0d", corrected_seen,
               corrected_sent, uncorrectable_seen, uncorrectable_sent);
      $fatal(1);
    end
    $display("%0d corrections and %0d detections passed on", corrected_seen, uncorrectable_seen);
    $display("TEST PASSED");
    $finish;
  end

endmodule
