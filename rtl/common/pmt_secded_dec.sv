// =============================================================================
// pmt_secded_dec.sv : SECDED Hamming decoder and corrector
// =============================================================================

module pmt_secded_dec #(
    parameter  int DATA_W  = 64,
    localparam int CHECK_W = pmt_secded_pkg::check_bits(DATA_W),
    localparam int CODE_W  = pmt_secded_pkg::code_width(DATA_W)
) (
    input  logic [CODE_W-1:0] codeword,
    output logic [DATA_W-1:0] data,
    output logic              corrected,
    output logic              uncorrectable
);

  localparam int HAMMING_W = DATA_W + CHECK_W;

  typedef logic [HAMMING_W:1] position_t;

  // Positions covered by check bit i
  function automatic position_t coverage(input int check);
    position_t mask;
    mask = '0;
    for (int p = 1; p <= HAMMING_W; p++) begin
      mask[p] = ((p >> check) & 1) == 1;
    end
    return mask;
  endfunction

  position_t               position;
  logic      [CHECK_W-1:0] syndrome;
  logic                    parity_error;

  assign position     = codeword[HAMMING_W-1:0];
  assign parity_error = ^codeword;

  for (genvar i = 0; i < CHECK_W; i++) begin : g_syndrome
    assign syndrome[i] = ^(position & coverage(i));
  end

  // Flip the addressed data position on a single error
  for (genvar p = 1; p <= HAMMING_W; p++) begin : g_gather
    if (!pmt_secded_pkg::is_power_of_two(p)) begin : g_data
      assign data[pmt_secded_pkg::data_index(
          p
      )] = position[p] ^ (parity_error && syndrome == CHECK_W'(p));
    end
  end

  assign corrected     = parity_error;
  assign uncorrectable = !parity_error && (syndrome != '0);

endmodule
