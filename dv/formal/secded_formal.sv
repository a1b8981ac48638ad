// =============================================================================
// secded_formal.sv : SECDED code against zero, one and two flipped bits
// =============================================================================

module secded_formal #(
    parameter  int DATA_W = 64,
    localparam int CODE_W = pmt_secded_pkg::code_width(DATA_W),
    localparam int BIT_W  = $clog2(CODE_W)
) (
    input logic [DATA_W-1:0] data,
    input logic [ BIT_W-1:0] first_bit,
    input logic [ BIT_W-1:0] second_bit
);

  logic [CODE_W-1:0] codeword;
  logic [CODE_W-1:0] first_mask;
  logic [CODE_W-1:0] second_mask;

  logic [DATA_W-1:0] clean_data;
  logic              clean_corrected;
  logic              clean_uncorrectable;
  logic [DATA_W-1:0] single_data;
  logic              single_corrected;
  logic              single_uncorrectable;
  logic [DATA_W-1:0] double_data;
  logic              double_corrected;
  logic              double_uncorrectable;

  // Free bit positions inside the code word
  always_comb begin
    assume (int'(first_bit) < CODE_W);
    assume (int'(second_bit) < CODE_W);
    assume (first_bit != second_bit);
  end

  assign first_mask  = CODE_W'(1) << first_bit;
  assign second_mask = CODE_W'(1) << second_bit;

  pmt_secded_enc #(
      .DATA_W(DATA_W)
  ) u_encoder (
      .data    (data),
      .codeword(codeword)
  );

  pmt_secded_dec #(
      .DATA_W(DATA_W)
  ) u_clean (
      .codeword     (codeword),
      .data         (clean_data),
      .corrected    (clean_corrected),
      .uncorrectable(clean_uncorrectable)
  );

  pmt_secded_dec #(
      .DATA_W(DATA_W)
  ) u_single (
      .codeword     (codeword ^ first_mask),
      .data         (single_data),
      .corrected    (single_corrected),
      .uncorrectable(single_uncorrectable)
  );

  pmt_secded_dec #(
      .DATA_W(DATA_W)
  ) u_double (
      .codeword     (codeword ^ first_mask ^ second_mask),
      .data         (double_data),
      .corrected    (double_corrected),
      .uncorrectable(double_uncorrectable)
  );

  always_comb begin
    clean_exact : assert (clean_data == data && !clean_corrected && !clean_uncorrectable);
    single_fixed : assert (single_data == data && single_corrected && !single_uncorrectable);
    double_flagged : assert (double_uncorrectable && !double_corrected);
  end

endmodule
