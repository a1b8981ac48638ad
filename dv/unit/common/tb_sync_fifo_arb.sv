// =============================================================================
// tb_sync_fifo_arb.sv : synchronous FIFO order and arbiter fairness
// =============================================================================
`timescale 1ns / 1ps

module tb_sync_fifo_arb;

  logic        clk = 1'b0;
  logic        reset;
  logic        in_valid;
  logic        in_ready;
  logic [15:0] in_data;
  logic        out_valid;
  logic        out_ready;
  logic [15:0] out_data;
  logic [ 2:0] count;
  logic [ 3:0] request;
  logic [ 3:0] grant;
  int          wins         [4];
  int          errors = 0;
  int          expected = 0;
  int          sent = 0;

  always #1 clk = ~clk;

  pmt_sync_fifo #(
      .WIDTH(16),
      .DEPTH(5)
  ) u_fifo (
      .clk      (clk),
      .reset    (reset),
      .in_valid (in_valid),
      .in_ready (in_ready),
      .in_data  (in_data),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data (out_data),
      .count    (count)
  );

  pmt_rr_arb #(
      .N(4)
  ) u_arb (
      .clk    (clk),
      .reset  (reset),
      .request(request),
      .accept (1'b1),
      .grant  (grant)
  );

  assign in_data = 16'(sent);

  always @(posedge clk) begin
    if (!reset) begin
      if (in_valid && in_ready) sent <= sent + 1;
      if (out_valid && out_ready) begin
        if (out_data != 16'(expected)) errors++;
        expected++;
      end
      for (int i = 0; i < 4; i++) if (grant[i]) wins[i]++;
    end
    in_valid  <= $urandom_range(3) != 0;
    out_ready <= $urandom_range(3) != 0;
    request   <= 4'b1111;
  end

  initial begin
    reset = 1'b1;
    repeat (3) @(posedge clk);
    reset = 1'b0;
    repeat (4000) @(posedge clk);
    for (int i = 0; i < 4; i++) begin
      if (wins[i] < 990 || wins[i] > 1010) begin
        $display("requester %0d won %0d times", i, wins[i]);
        errors++;
      end
    end
    if (errors != 0 || expected < 2000) begin
      $display("TEST FAILED: %0d errors, %0d words", errors, expected);
      $fatal(1);
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
