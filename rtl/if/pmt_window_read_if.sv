// =============================================================================
// pmt_window_read_if.sv : stage-2 window reads from the subband ring
// =============================================================================

interface pmt_window_read_if;
  import pmt_pkg::*;

  localparam int TAG_W = 8;

  // One request reads 1 to 4 beats of 16 coarse samples from one series
  logic                            req_valid;
  logic                            req_ready;
  beam_t                           req_beam;
  subband_t                        req_subband;
  coarse_trial_t                   req_trial;
  seq_t                            req_first_seq;
  logic          [            2:0] req_beats;
  logic          [      TAG_W-1:0] req_tag;

  // Responses in request order, always accepted
  logic                            rsp_valid;
  logic                            rsp_last;
  logic                            rsp_invalid;
  logic          [      TAG_W-1:0] rsp_tag;
  logic          [DRAM_DATA_W-1:0] rsp_data;

  modport client(
      output req_valid, req_beam, req_subband, req_trial, req_first_seq, req_beats, req_tag,
      input req_ready, rsp_valid, rsp_last, rsp_invalid, rsp_tag, rsp_data
  );
  modport manager(
      input req_valid, req_beam, req_subband, req_trial, req_first_seq, req_beats, req_tag,
      output req_ready, rsp_valid, rsp_last, rsp_invalid, rsp_tag, rsp_data
  );
endinterface
