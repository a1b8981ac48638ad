// =============================================================================
// tb_ram_macros.sv : RAM wrappers tiled onto platform macro models
// =============================================================================

module tb_ram_macros;

  localparam int LANES = 11;
  localparam int WATCHDOG_CYCLES = 100000;

  logic clk = 1'b0;
  logic [LANES-1:0] done;
  int errors[LANES];
  int checks[LANES];

  always #1 clk = ~clk;

  // ---------------------------------------------------------------------------
  // Lanes: one wrapper shape each
  // ---------------------------------------------------------------------------
  // 1R1W: one column of 128x64 tiles, a 2x2 grid on a depth that is not a power
  // of two, 32x46 tiles, one padded tile, and two arrays that stay in flops
  tb_ram_macro_lane #(
      .WIDTH(19),
      .DEPTH(512)
  ) u_lane_0 (
      .clk(clk),
      .done(done[0]),
      .errors(errors[0]),
      .checks(checks[0])
  );
  tb_ram_macro_lane #(
      .WIDTH(72),
      .DEPTH(200)
  ) u_lane_1 (
      .clk(clk),
      .done(done[1]),
      .errors(errors[1]),
      .checks(checks[1])
  );
  tb_ram_macro_lane #(
      .WIDTH(46),
      .DEPTH(96)
  ) u_lane_2 (
      .clk(clk),
      .done(done[2]),
      .errors(errors[2]),
      .checks(checks[2])
  );
  tb_ram_macro_lane #(
      .WIDTH(40),
      .DEPTH(128)
  ) u_lane_3 (
      .clk(clk),
      .done(done[3]),
      .errors(errors[3]),
      .checks(checks[3])
  );
  tb_ram_macro_lane #(
      .WIDTH(64),
      .DEPTH(64),
      .EXPECT_MACRO(1'b0)
  ) u_lane_4 (
      .clk(clk),
      .done(done[4]),
      .errors(errors[4]),
      .checks(checks[4])
  );

  // One port: one large tile, a 3x5 grid of small tiles, wide tiles, a
  // multi-row depth that is not a power of two, and an array in flops
  tb_ram_macro_lane #(
      .WIDTH(39),
      .DEPTH(2048),
      .ONE_PORT(1'b1)
  ) u_lane_5 (
      .clk(clk),
      .done(done[5]),
      .errors(errors[5]),
      .checks(checks[5])
  );
  tb_ram_macro_lane #(
      .WIDTH(72),
      .DEPTH(300),
      .ONE_PORT(1'b1)
  ) u_lane_6 (
      .clk(clk),
      .done(done[6]),
      .errors(errors[6]),
      .checks(checks[6])
  );
  tb_ram_macro_lane #(
      .WIDTH(256),
      .DEPTH(256),
      .ONE_PORT(1'b1)
  ) u_lane_7 (
      .clk(clk),
      .done(done[7]),
      .errors(errors[7]),
      .checks(checks[7])
  );
  tb_ram_macro_lane #(
      .WIDTH(30),
      .DEPTH(700),
      .ONE_PORT(1'b1)
  ) u_lane_8 (
      .clk(clk),
      .done(done[8]),
      .errors(errors[8]),
      .checks(checks[8])
  );
  tb_ram_macro_lane #(
      .WIDTH(16),
      .DEPTH(128),
      .ONE_PORT(1'b1),
      .EXPECT_MACRO(1'b0)
  ) u_lane_9 (
      .clk(clk),
      .done(done[9]),
      .errors(errors[9]),
      .checks(checks[9])
  );

  // 1R1W below the macro size, placed on macros at the instance's request
  tb_ram_macro_lane #(
      .WIDTH(55),
      .DEPTH(32),
      .MACRO_MIN_BITS(0)
  ) u_lane_10 (
      .clk(clk),
      .done(done[10]),
      .errors(errors[10]),
      .checks(checks[10])
  );

  // ---------------------------------------------------------------------------
  // Verdict
  // ---------------------------------------------------------------------------
  initial begin
    int total_errors;
    int total_checks;
    for (int cycle = 0; cycle < WATCHDOG_CYCLES; cycle++) begin
      @(posedge clk);
      if (&done) break;
    end
    if (!(&done)) begin
      $display("TEST FAILED: watchdog expired");
      $fatal(1);
    end
    total_errors = 0;
    total_checks = 0;
    for (int lane = 0; lane < LANES; lane++) begin
      $display("lane %0d: %0d checks, %0d errors", lane, checks[lane], errors[lane]);
      total_errors += errors[lane];
      total_checks += checks[lane];
      if (checks[lane] < 1000) begin
        $display("TEST FAILED: lane %0d made only %0d checks", lane, checks[lane]);
        $fatal(1);
      end
    end
    if (total_errors != 0) begin
      $display("TEST FAILED: %0d mismatches in %0d checks", total_errors, total_checks);
      $fatal(1);
    end
    $display("TEST PASSED: %0d checks", total_checks);
    $finish;
  end

endmodule
