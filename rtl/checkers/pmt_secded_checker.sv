// =============================================================================
// pmt_secded_checker.sv : SECDED decode of written words with injected flips
// =============================================================================

module pmt_secded_checker #(
    parameter  int DATA_W = 64,
    localparam int CODE_W = pmt_secded_pkg::code_width(DATA_W),
    localparam int BIT_W  = $clog2(CODE_W)
) (
    input logic              clk,
    input logic              reset,
    input logic              write_enable,
    input logic [DATA_W-1:0] write_data,
    input logic [CODE_W-1:0] write_code
);

  // ---------------------------------------------------------------------------
  // Flip positions
  // ---------------------------------------------------------------------------
  // The first flip walks the code word one bit per write and the distance to
  // the second steps once per lap, so every pair is reached over many writes.
  logic [BIT_W-1:0] first_bit;
  logic [BIT_W-1:0] distance;
  logic [  BIT_W:0] second_sum;
  logic [BIT_W-1:0] second_bit;

  assign second_sum = (BIT_W + 1)'(first_bit) + (BIT_W + 1)'(distance) + 1'b1;
  assign second_bit = (int'(second_sum) >= CODE_W) ? BIT_W'(int'(second_sum) - CODE_W) : BIT_W'(second_sum);

  always_ff @(posedge clk) begin
    if (reset) begin
      first_bit <= '0;
      distance  <= '0;
    end else if (write_enable) begin
      if (int'(first_bit) == CODE_W - 1) begin
        first_bit <= '0;
        distance  <= (int'(distance) == CODE_W - 2) ? '0 : distance + 1'b1;
      end else begin
        first_bit <= first_bit + 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Decoders
  // ---------------------------------------------------------------------------
  logic [CODE_W-1:0] first_mask;
  logic [CODE_W-1:0] second_mask;

  logic [DATA_W-1:0] clean_data;
  logic              clean_corrected;
  logic              clean_uncorrectable;
  logic [DATA_W-1:0] single_data;
  logic              single_corrected;
  logic              single_uncorrectable;
  // Data of a double error carries no promise
  /* verilator lint_off UNUSEDSIGNAL */
  logic [DATA_W-1:0] double_data;
  /* verilator lint_on UNUSEDSIGNAL */
  logic              double_corrected;
  logic              double_uncorrectable;

  assign first_mask  = CODE_W'(1) << first_bit;
  assign second_mask = CODE_W'(1) << second_bit;

  pmt_secded_dec #(
      .DATA_W(DATA_W)
  ) u_clean (
      .codeword     (write_code),
      .data         (clean_data),
      .corrected    (clean_corrected),
      .uncorrectable(clean_uncorrectable)
  );

  pmt_secded_dec #(
      .DATA_W(DATA_W)
  ) u_single (
      .codeword     (write_code ^ first_mask),
      .data         (single_data),
      .corrected    (single_corrected),
      .uncorrectable(single_uncorrectable)
  );

  pmt_secded_dec #(
      .DATA_W(DATA_W)
  ) u_double (
      .codeword     (write_code ^ first_mask ^ second_mask),
      .data         (double_data),
      .corrected    (double_corrected),
      .uncorrectable(double_uncorrectable)
  );

  // ---------------------------------------------------------------------------
  // Decode outcomes
  // ---------------------------------------------------------------------------
  clean_exact :
  assert property (@(posedge clk) disable iff (reset)
                   write_enable |-> clean_data == write_data && !clean_corrected && !clean_uncorrectable);

  single_fixed :
  assert property (@(posedge clk) disable iff (reset)
                   write_enable |-> single_data == write_data && single_corrected && !single_uncorrectable);

  double_flagged :
  assert property (@(posedge clk) disable iff (reset)
                   write_enable |-> double_uncorrectable && !double_corrected);

endmodule
