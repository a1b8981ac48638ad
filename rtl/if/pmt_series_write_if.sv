// =============================================================================
// pmt_series_write_if.sv : coarse series blocks into the subband ring
// =============================================================================

interface pmt_series_write_if;
  import pmt_pkg::*;

  // Two beats of 16 coarse samples per series block, sample 0 in bits 15:0
  logic                            valid;
  logic                            ready;
  beam_t                           beam;
  block_t                          block;
  subband_t                        subband;
  coarse_trial_t                   trial;
  logic                            last;
  logic          [DRAM_DATA_W-1:0] data;

  modport client(output valid, beam, block, subband, trial, last, data, input ready);
  modport manager(input valid, beam, block, subband, trial, last, data, output ready);
endinterface
