// =============================================================================
// pmt_count_if.sv : counter increments towards the register block
// =============================================================================

interface pmt_count_if;
  import pmt_pkg::*;

  // One increment per cycle per connection
  logic                     valid;
  logic  [COUNTER_ID_W-1:0] counter;
  beam_t                    beam;

  modport source(output valid, counter, beam);
  modport sink(input valid, counter, beam);
endinterface
