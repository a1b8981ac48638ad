// =============================================================================
// pmt_record_if.sv : candidate records
// =============================================================================

interface pmt_record_if;
  import pmt_pkg::*;

  logic    valid;
  logic    ready;
  record_t record;

  modport source(output valid, record, input ready);
  modport sink(input valid, record, output ready);
endinterface
