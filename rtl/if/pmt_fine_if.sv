// =============================================================================
// pmt_fine_if.sv : fine-trial samples from stage 2 to the boxcars
// =============================================================================

interface pmt_fine_if;
  import pmt_pkg::*;

  logic          valid;
  logic          ready;
  beam_t         beam;
  block_t        block;
  logic          bank;
  logic          epoch_start;
  fine_trial_t   trial;
  sample_index_t sample;
  fine_sample_t  value;
  logic          first;
  logic          last;

  modport source(
      output valid, beam, block, bank, epoch_start, trial, sample, value, first, last,
      input ready
  );
  modport sink(
      input valid, beam, block, bank, epoch_start, trial, sample, value, first, last,
      output ready
  );
endinterface
