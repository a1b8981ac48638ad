// =============================================================================
// pmt_log_if.sv : error-log events towards the register block
// =============================================================================

interface pmt_log_if;
  import pmt_pkg::*;

  logic       valid;
  logic       ready;
  log_event_t event_entry;

  modport source(output valid, event_entry, input ready);
  modport sink(input valid, event_entry, output ready);
endinterface
