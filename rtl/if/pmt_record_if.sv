// =============================================================================
// pmt_record_if.sv : candidate records
// =============================================================================

interface pmt_record_if;
  import pmt_pkg::*;

  logic    valid;
  logic    ready;
  record_t record;
  chain_t  chain;

  // Credits returned by the sink, one for each record that left its FIFO or
  // was dropped at its input in the cycle before
  logic [CREDIT_RETURN_W-1:0] credit;

  modport source(output valid, record, chain, input ready, credit);
  modport sink(input valid, record, chain, output ready, credit);
endinterface
