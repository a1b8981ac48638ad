// =============================================================================
// pmt_secded_enc.sv : SECDED Hamming encoder
// =============================================================================

module pmt_secded_enc #(
    parameter int DATA_W = 64,
    localparam int CHECK_W = pmt_secded_pkg::check_bits(DATA_W),
    localparam int CODE_W = pmt_secded_pkg::code_width(DATA_W)
) (
    input  logic [DATA_W-1:0] data,
    output logic [CODE_W-1:0] codeword
);

  // Codeword bit p-1 holds Hamming position p, the top bit is overall parity
  localparam int HAMMING_W = DATA_W + CHECK_W;

  logic [HAMMING_W:1] position;

  always_comb begin
    int data_index;
    position   = '0;
    data_index = 0;

    // Scatter data over the non-power-of-two positions
    for (int p = 1; p <= HAMMING_W; p++) begin
      if (!pmt_secded_pkg::is_power_of_two(p)) begin
        position[p] = data[data_index];
        data_index++;
      end
    end

    // Check bit i covers every position with bit i set
    for (int i = 0; i < CHECK_W; i++) begin
      logic parity;
      parity = 1'b0;
      for (int p = 1; p <= HAMMING_W; p++) begin
        if (((p >> i) & 1) == 1 && p != (1 << i)) begin
          parity ^= position[p];
        end
      end
      position[1<<i] = parity;
    end
  end

  assign codeword = {^position, position};

endmodule
