// =============================================================================
// pmt_secded_dec.sv : SECDED Hamming decoder and corrector
// =============================================================================

module pmt_secded_dec #(
    parameter int DATA_W = 64,
    localparam int CHECK_W = pmt_secded_pkg::check_bits(DATA_W),
    localparam int CODE_W = pmt_secded_pkg::code_width(DATA_W)
) (
    input  logic [CODE_W-1:0] codeword,
    output logic [DATA_W-1:0] data,
    output logic              corrected,
    output logic              uncorrectable
);

  localparam int HAMMING_W = DATA_W + CHECK_W;

  logic [HAMMING_W:1] position;
  logic [CHECK_W-1:0] syndrome;
  logic               parity_error;
  logic [HAMMING_W:1] fixed;

  assign position     = codeword[HAMMING_W-1:0];
  assign parity_error = ^codeword;

  // Syndrome
  always_comb begin
    for (int i = 0; i < CHECK_W; i++) begin
      logic parity;
      parity = 1'b0;
      for (int p = 1; p <= HAMMING_W; p++) begin
        if (((p >> i) & 1) == 1) begin
          parity ^= position[p];
        end
      end
      syndrome[i] = parity;
    end
  end

  // Flip the addressed position on a single error
  always_comb begin
    fixed = position;
    if (parity_error) begin
      for (int p = 1; p <= HAMMING_W; p++) begin
        if (syndrome == CHECK_W'(p)) begin
          fixed[p] = ~position[p];
        end
      end
    end
  end

  // Gather data from the non-power-of-two positions
  always_comb begin
    int data_index;
    data       = '0;
    data_index = 0;
    for (int p = 1; p <= HAMMING_W; p++) begin
      if (!pmt_secded_pkg::is_power_of_two(p)) begin
        data[data_index] = fixed[p];
        data_index++;
      end
    end
  end

  assign corrected     = parity_error;
  assign uncorrectable = !parity_error && (syndrome != '0);

endmodule
