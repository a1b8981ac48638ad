// =============================================================================
// pmt_box_if.sv : best boxcar per trial and sample
// =============================================================================

interface pmt_box_if;
  import pmt_pkg::*;

  logic                           valid;
  logic                           ready;
  beam_t                          beam;
  block_t                         block;
  logic                           bank;
  logic                           epoch_start;
  fine_trial_t                    trial;
  sample_index_t                  sample;
  width_index_t                   width_index;
  snr_t                           snr;
  logic                           snr_valid;
  logic          [FRACTION_W-1:0] valid_fraction;
  logic                           first;
  logic                           last;

  modport source(
      output valid, beam, block, bank, epoch_start, trial, sample, width_index, snr,
                         snr_valid, valid_fraction, first, last,
      input ready
  );
  modport sink(
      input  valid, beam, block, bank, epoch_start, trial, sample, width_index, snr,
                         snr_valid, valid_fraction, first, last,
      output ready
  );
endinterface
