// =============================================================================
// tb_inv_sqrt.sv : inverse square root accuracy and latency
// =============================================================================

module tb_inv_sqrt;

  logic        clk = 1'b0;
  logic        reset;
  logic        in_valid;
  logic [31:0] in_value;
  logic        out_valid;
  logic [15:0] out_mantissa;
  logic [ 4:0] out_shift;
  logic [31:0] sent         [$];
  int          errors = 0;
  int          checked = 0;
  real         worst = 0.0;

  always #1 clk = ~clk;

  pmt_inv_sqrt dut (
      .clk         (clk),
      .reset       (reset),
      .in_valid    (in_valid),
      .in_value    (in_value),
      .out_valid   (out_valid),
      .out_mantissa(out_mantissa),
      .out_shift   (out_shift)
  );

  // Relative error against the real-valued result, one Newton step from the seed
  always @(posedge clk) begin
    if (!reset && out_valid) begin
      logic [31:0] x;
      real         estimate;
      real         error;
      x = sent.pop_front();
      if (x == 0) begin
        if (out_mantissa != 0) errors++;
      end else begin
        estimate = real'(out_mantissa) / 32768.0 / real'(64'(1) << out_shift);
        error = estimate * $sqrt(real'(x)) - 1.0;
        if (error < 0.0) error = -error;
        if (error > worst) worst = error;
        if (error > 4.0e-4) begin
          $display("x %0d: mantissa %0d shift %0d error %f", x, out_mantissa, out_shift, error);
          errors++;
        end
      end
      checked++;
    end
  end

  initial begin
    reset = 1'b1;
    in_valid = 1'b0;
    repeat (3) @(posedge clk);
    reset = 1'b0;
    for (int i = 0; i < 20000; i++) begin
      @(negedge clk);
      in_valid = $urandom_range(3) != 0;
      case (i % 4)
        0: in_value = 32'(i);
        1: in_value = $urandom();
        2: in_value = $urandom() >> $urandom_range(31);
        default: in_value = 32'hFFFF_FFFF - 32'(i);
      endcase
      if (in_valid) sent.push_back(in_value);
    end
    @(negedge clk);
    in_valid = 1'b0;
    repeat (8) @(negedge clk);
    if (errors != 0 || sent.size() != 0 || checked < 10000) begin
      $display("TEST FAILED: %0d errors, %0d left, %0d checked", errors, sent.size(), checked);
      $fatal(1);
    end
    $display("TEST PASSED: worst relative error %e", worst);
    $finish;
  end

endmodule
