// =============================================================================
// pmt_tile_read_if.sv : stage-1 tile reads from the input ring
// =============================================================================

interface pmt_tile_read_if;
  import pmt_pkg::*;

  localparam int TILES = NUM_CHANNELS / 128;
  localparam int TILE_W = (TILES > 1) ? $clog2(TILES) : 1;

  // One request reads 128 channels of one spectrum as four beats
  logic                    req_valid;
  logic                    req_ready;
  beam_t                   req_beam;
  seq_t                    req_seq;
  logic  [     TILE_W-1:0] req_tile;

  // Responses in request order, always accepted
  logic                    rsp_valid;
  logic                    rsp_last;
  logic                    rsp_invalid;
  logic  [DRAM_DATA_W-1:0] rsp_data;

  modport client(
      output req_valid, req_beam, req_seq, req_tile,
      input req_ready, rsp_valid, rsp_last, rsp_invalid, rsp_data
  );
  modport manager(
      input req_valid, req_beam, req_seq, req_tile,
      output req_ready, rsp_valid, rsp_last, rsp_invalid, rsp_data
  );
endinterface
