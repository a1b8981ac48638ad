// =============================================================================
// pmt_token_if.sv : beam-block token handshake
// =============================================================================

interface pmt_token_if;
  import pmt_pkg::*;

  logic         valid;
  logic         ready;
  block_token_t token;

  modport source(output valid, token, input ready);
  modport sink(input valid, token, output ready);
endinterface
