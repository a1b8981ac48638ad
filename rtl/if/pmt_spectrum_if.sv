// =============================================================================
// pmt_spectrum_if.sv : normalized spectra towards the input ring
// =============================================================================

interface pmt_spectrum_if;
  import pmt_pkg::*;

  logic                    valid;
  logic                    ready;
  beam_t                   beam;
  seq_t                    seq;
  logic                    epoch_start;
  logic                    bank;
  logic                    last;
  logic                    invalid;
  logic  [DRAM_DATA_W-1:0] data;

  modport source(output valid, beam, seq, epoch_start, bank, last, invalid, data, input ready);
  modport sink(input valid, beam, seq, epoch_start, bank, last, invalid, data, output ready);
endinterface
