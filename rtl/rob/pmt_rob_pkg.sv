// =============================================================================
// pmt_rob_pkg.sv : sequence arithmetic of the reorder window
// =============================================================================

package pmt_rob_pkg;
  import pmt_pkg::*;

  // Outcome of a packet at its end of frame
  typedef enum logic [2:0] {
    DECIDE_DROP,
    DECIDE_SHARED,
    DECIDE_PLACE,
    DECIDE_OVERRUN
  } decide_t;

  // Serial distance a - b, negative when a lies before b
  function automatic logic signed [SEQ_W-1:0] sdiff(input seq_t a, input seq_t b);
    return signed'(a - b);
  endfunction

  // First block boundary at or after value
  function automatic seq_t block_ceiling(input seq_t value);
    return (value + seq_t'(BLOCK_SPECTRA - 1)) & ~seq_t'(BLOCK_SPECTRA - 1);
  endfunction

endpackage
