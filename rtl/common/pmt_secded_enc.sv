// =============================================================================
// pmt_secded_enc.sv : SECDED Hamming encoder
// =============================================================================

module pmt_secded_enc #(
    parameter  int DATA_W  = 64,
    localparam int CHECK_W = pmt_secded_pkg::check_bits(DATA_W),
    localparam int CODE_W  = pmt_secded_pkg::code_width(DATA_W)
) (
    input  logic [DATA_W-1:0] data,
    output logic [CODE_W-1:0] codeword
);

  // Codeword bit p-1 holds Hamming position p, the top bit is overall parity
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

  position_t scattered;
  position_t position;

  // Data over the non-power-of-two positions
  for (genvar p = 1; p <= HAMMING_W; p++) begin : g_scatter
    if (pmt_secded_pkg::is_power_of_two(p)) begin : g_check_slot
      assign scattered[p] = 1'b0;
    end else begin : g_data_slot
      assign scattered[p] = data[pmt_secded_pkg::data_index(p)];
    end
  end

  // Check bits at the power-of-two positions
  for (genvar p = 1; p <= HAMMING_W; p++) begin : g_position
    if (pmt_secded_pkg::is_power_of_two(p)) begin : g_check
      assign position[p] = ^(scattered & coverage($clog2(p)));
    end else begin : g_data
      assign position[p] = scattered[p];
    end
  end

  assign codeword = {^position, position};

endmodule
