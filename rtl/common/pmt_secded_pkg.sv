// =============================================================================
// pmt_secded_pkg.sv : SECDED code geometry
// =============================================================================

package pmt_secded_pkg;

  // Hamming check bits for a data width
  function automatic int check_bits(input int data_width);
    int bits;
    bits = 1;
    while ((1 << bits) < data_width + bits + 1) begin
      bits++;
    end
    return bits;
  endfunction

  // Hamming bits plus the overall parity bit
  function automatic int code_width(input int data_width);
    return data_width + check_bits(data_width) + 1;
  endfunction

  function automatic bit is_power_of_two(input int value);
    return (value & (value - 1)) == 0;
  endfunction

  // Data bit held at a non-power-of-two Hamming position
  function automatic int data_index(input int position);
    int powers;
    powers = 0;
    for (int q = 1; q <= position; q = q << 1) begin
      powers++;
    end
    return position - powers - 1;
  endfunction

endpackage
