// =============================================================================
// pmt_mem_pkg.sv : ring manager constants, counters and event type
// =============================================================================

package pmt_mem_pkg;
  import pmt_pkg::*;

  // ---------------------------------------------------------------------------
  // Ring pacing
  // ---------------------------------------------------------------------------
  // Stage 1 reads up to 160 samples of history, five blocks behind its token
  localparam int unsigned INPUT_HISTORY_BLOCKS = 5;
  localparam int unsigned INPUT_LEAD_BLOCKS = unsigned'(INPUT_RING_BLOCKS) - INPUT_HISTORY_BLOCKS - 1;
  localparam int unsigned SUBBAND_LEAD_MAX = 2;
  localparam int INPUT_SLOT_W = $clog2(INPUT_RING_BLOCKS);
  localparam int RING_SLOT_W = 8;
  localparam int PENDING_W = 3;
  localparam int TILES = NUM_CHANNELS / 128;
  localparam int TILE_INDEX_W = (TILES > 1) ? $clog2(TILES) : 1;

  // ---------------------------------------------------------------------------
  // AXI
  // ---------------------------------------------------------------------------
  localparam logic [1:0] AXI_ID_INPUT = 2'd0;
  localparam logic [1:0] AXI_ID_SERIES = 2'd1;
  localparam logic [1:0] AXI_ID_TILE = 2'd2;
  localparam logic [1:0] AXI_ID_WINDOW = 2'd3;
  localparam logic [2:0] AXI_SIZE_BEAT = 3'd5;
  localparam logic [1:0] AXI_BURST_INCR = 2'd1;
  localparam int unsigned MAX_OUTSTANDING = 16;
  localparam int OUTSTANDING_W = 5;
  localparam int unsigned READ_QUEUE_DEPTH = 32;
  localparam int SERIES_INDEX_W = BEAM_W + SUBBAND_W + COARSE_TRIAL_W;

  // ---------------------------------------------------------------------------
  // Response kinds
  // ---------------------------------------------------------------------------
  typedef enum logic [1:0] {
    KIND_DRAM    = 2'd0,
    KIND_FLAGGED = 2'd1,
    KIND_INVALID = 2'd2
  } response_kind_t;

  // ---------------------------------------------------------------------------
  // Counter ids, equal to the log codes
  // ---------------------------------------------------------------------------
  localparam logic [7:0] MEM_SPECTRA = 8'd0;
  localparam logic [7:0] MEM_INVALID_SPECTRA = 8'd1;
  localparam logic [7:0] MEM_SEQUENCE_ERROR = 8'd2;
  localparam logic [7:0] MEM_INPUT_WRITE_ERROR = 8'd3;
  localparam logic [7:0] MEM_SERIES_WRITE_ERROR = 8'd4;
  localparam logic [7:0] MEM_SERIES_REJECTED = 8'd5;
  localparam logic [7:0] MEM_TILE_READ_ERROR = 8'd6;
  localparam logic [7:0] MEM_WINDOW_READ_ERROR = 8'd7;
  localparam logic [7:0] MEM_TILE_FLAGGED = 8'd8;
  localparam logic [7:0] MEM_WINDOW_FLAGGED = 8'd9;
  localparam logic [7:0] MEM_TILE_BAD_SLOT = 8'd10;
  localparam logic [7:0] MEM_WINDOW_BAD_SLOT = 8'd11;
  localparam logic [7:0] MEM_TILE_GUARD = 8'd12;
  localparam logic [7:0] MEM_WINDOW_GUARD = 8'd13;
  localparam logic [7:0] MEM_TIMEOUT_ID0 = 8'd14;
  localparam logic [7:0] MEM_LATE_ID0 = 8'd18;
  localparam logic [7:0] MEM_UNEXPECTED_RESPONSE = 8'd22;
  localparam logic [7:0] MEM_TOKEN_ERROR = 8'd23;
  localparam logic [7:0] MEM_FATAL = 8'd24;
  localparam logic [7:0] MEM_CONFIG_ERROR = 8'd25;
  localparam logic [7:0] MEM_LOG_LOST = 8'd26;
  localparam logic [7:0] MEM_QUEUE_ECC_CORRECTED = 8'd27;
  localparam logic [7:0] MEM_QUEUE_ECC_ERROR = 8'd28;

  // ---------------------------------------------------------------------------
  // Internal event with a counter increment, a log entry or both
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic        count;
    logic        log;
    logic [7:0]  code;
    beam_t       beam;
    logic [31:0] info;
  } mem_event_t;

  function automatic mem_event_t make_event(input logic count, input logic log,
                                            input logic [7:0] code, input beam_t beam,
                                            input logic [31:0] info);
    mem_event_t result;
    result.count = count;
    result.log   = log;
    result.code  = code;
    result.beam  = beam;
    result.info  = info;
    return result;
  endfunction

  function automatic logic [31:0] block_info(input logic [1:0] response, input block_t block);
    return {response, 3'b000, block[26:0]};
  endfunction

endpackage
