// =============================================================================
// pmt_record_if.sv : candidate records
// =============================================================================

interface pmt_record_if;
  import pmt_pkg::*;

  logic    valid;
  logic    ready;
  record_t record;
  chain_t  chain;

  modport source(output valid, record, chain, input ready);
  modport sink(input valid, record, chain, output ready);
endinterface
