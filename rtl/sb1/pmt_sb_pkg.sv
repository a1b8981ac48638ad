// =============================================================================
// pmt_sb_pkg.sv : sizes and table formats of the dedispersion stages
// =============================================================================

package pmt_sb_pkg;
  import pmt_pkg::*;

  // ---------------------------------------------------------------------------
  // Load protocol of both tables
  // ---------------------------------------------------------------------------
  localparam logic [15:0] TABLE_START = 16'hFFF0;
  localparam logic [15:0] TABLE_SEAL = 16'hFFF1;

  // Core cycles of one beam-block at full load (0.625 channel-samples/cycle)
  localparam int BEAM_BLOCK_CYCLES = (256 * NUM_CHANNELS) / 5;
  localparam int PLAN_BUDGET = (9 * BEAM_BLOCK_CYCLES) / 10;

  // ---------------------------------------------------------------------------
  // Stage 1
  // ---------------------------------------------------------------------------
  localparam int TILES = NUM_CHANNELS / 128;
  localparam int TILE_W = (TILES > 1) ? $clog2(TILES) : 1;
  localparam int TILE_SUBBANDS = 4;
  localparam int LANES1 = 16;
  localparam int MAX_TILE_HISTORY = 160;
  localparam int TILE_ROWS = 12;
  localparam int ROW_W = 4;
  localparam int MAX_LEVELS = 5;
  localparam int LEVEL_ROWS = 512;
  localparam int LEVEL_ENTRIES = 256;
  localparam int LEVEL_GAP = 8;
  localparam int SUBBAND_GAP = 8;
  localparam int PLAN_DEPTH = 12 * NUM_CHANNELS;
  localparam int PLAN_ADDR_W = $clog2(PLAN_DEPTH);
  localparam logic [15:0] PLAN_SUBBAND_BASE = 16'h0040;
  localparam logic [15:0] PLAN_ENTRY_BASE = 16'h0080;

  // Partial sums: 32 samples of +-127 and their count
  localparam int PART_SUM_W = 13;
  localparam int PART_COUNT_W = 6;
  localparam int PART_W = PART_SUM_W + PART_COUNT_W;

  typedef struct packed {
    logic signed [PART_SUM_W-1:0] total;
    logic [PART_COUNT_W-1:0]      count;
  } part_t;

  typedef struct packed {
    logic [3:0] reserved;
    logic       level_end;
    logic [3:0] rows;
    logic [6:0] offset;
    logic [7:0] b;
    logic [7:0] a;
  } plan_entry_t;

  typedef struct packed {
    logic [15:0] first;
    logic [2:0]  levels;
  } subband_header_t;

  // Descriptor of one plan entry, ready for row issue
  typedef struct packed {
    logic [7:0] a;
    logic [7:0] b;
    logic [6:0] offset;
    logic [3:0] rows;
    logic       level_end;
    logic [2:0] level;
    logic [8:0] base_a;
    logic [3:0] rows_a;
    logic [8:0] base_b;
    logic [3:0] rows_b;
    logic       error;
  } descriptor_t;

  // One row of 16 samples for the lanes
  typedef struct packed {
    logic          valid;
    logic          tile_start;
    logic          leaf;
    logic          read;
    logic          slot;
    logic [1:0]    local_subband;
    logic [7:0]    a;
    logic [7:0]    b;
    logic          a_ok;
    logic          b_ok;
    logic [6:0]    offset;
    logic [3:0]    row;
    logic [7:0]    history;
    logic          region_in;
    logic          region_out;
    logic [8:0]    base_a;
    logic [3:0]    rows_a;
    logic [8:0]    base_b;
    logic [3:0]    rows_b;
    logic [8:0]    base_out;
    logic          write_work;
    logic          output_row;
    logic          last;
    logic          force_invalid;
    logic          block_end;
    subband_t      subband;
    coarse_trial_t trial;
    block_token_t  token;
  } row_command_t;

  // Series beat or block end towards the writer
  typedef struct packed {
    logic                   beat;
    logic                   block_end;
    block_token_t           token;
    subband_t               subband;
    coarse_trial_t          trial;
    logic                   last;
    logic [DRAM_DATA_W-1:0] data;
  } writer_entry_t;

  // ---------------------------------------------------------------------------
  // Stage 2
  // ---------------------------------------------------------------------------
  localparam int LANES2 = 32;
  localparam int CACHE_SLOTS = 3;
  localparam int WINDOW_SAMPLES = 64;
  localparam int DELAY_ENTRIES = NUM_GROUPS * NUM_SUBBANDS;
  localparam int DELAY_DEPTH = 2 * DELAY_ENTRIES;
  localparam int DELAY_ENTRY_W = $clog2(DELAY_ENTRIES);
  localparam int OFFSET_W = 11;
  // Four window cache RAMs, the window parameters, two accumulator buffers
  localparam int SUM_SCRUB_SOURCES = 7;
  localparam int DELTA_W = 4;

  typedef struct packed {
    logic [6:0]          coarse_trial;
    logic [OFFSET_W-1:0] base;
    logic [31:0]         deltas;
  } delay_entry_t;

  // Fine-sample accumulator of one lane, as wide as the subband count needs
  localparam int FINE_TOTAL_W = 10 + SUBBAND_W;
  localparam int FINE_COUNT_W = $clog2(SUBBAND_CHANNELS * NUM_SUBBANDS + 1);

  typedef struct packed {
    logic signed [FINE_TOTAL_W-1:0] total;
    logic [FINE_COUNT_W-1:0]        count;
  } fine_part_t;

  // ---------------------------------------------------------------------------
  // Counter ids and log codes
  // ---------------------------------------------------------------------------
  localparam int COUNT_BLOCKS = 0;
  localparam int COUNT_INVALID_UNITS = 1;
  localparam int COUNT_OVERRUNS = 2;
  localparam int COUNT_TABLE_REJECTS = 3;
  localparam int COUNT_LOAD_ERRORS = 4;
  localparam int COUNT_ECC_CORRECTED = 5;
  localparam int COUNT_ECC_UNCORRECTABLE = 6;
  localparam int COUNT_NO_TABLE = 7;
  localparam int COUNT_INVALID_READS = 8;
  localparam int COUNT_TABLE_REPAIRS = 9;
  localparam int COUNTERS = 10;

  // Counters kept per beam (the others count on beam 0)
  localparam logic [COUNTERS-1:0] COUNT_PER_BEAM = (1 << COUNT_BLOCKS) |
      (1 << COUNT_INVALID_UNITS) | (1 << COUNT_OVERRUNS) | (1 << COUNT_NO_TABLE) |
      (1 << COUNT_INVALID_READS);

  // Per-beam counters that can count in every cycle keep a count per beam
  localparam logic [COUNTERS-1:0] COUNT_BEAM_COUNTS = 1 << COUNT_INVALID_READS;

  // Log code is index + 1
  localparam int LOG_OVERRUN = 0;
  localparam int LOG_REJECT = 1;
  localparam int LOG_LOAD_ERROR = 2;
  localparam int LOG_DOUBLE_ERROR = 3;
  localparam int LOG_NO_TABLE = 4;
  localparam int LOG_INVALID_UNIT = 5;
  localparam int LOG_REPAIRED = 6;
  localparam int LOG_CODES = 7;

  localparam logic [3:0] MEMORY_TABLE = 4'd0;
  localparam logic [3:0] MEMORY_TILE = 4'd1;
  localparam logic [3:0] MEMORY_WORK = 4'd2;
  localparam logic [3:0] MEMORY_QUEUE = 4'd3;

  // ---------------------------------------------------------------------------
  // ECC reports of one cycle
  // ---------------------------------------------------------------------------
  localparam int SCRUB_SUM_W = 7;
  localparam int REPORTS_MAX = 127;

  function automatic logic [SCRUB_SUM_W-1:0] report_sum(input logic [REPORTS_MAX-1:0] reports);
    logic [SCRUB_SUM_W-1:0] sum;
    sum = '0;
    for (int i = 0; i < REPORTS_MAX; i++) begin
      sum = sum + SCRUB_SUM_W'(reports[i]);
    end
    return sum;
  endfunction

  // ---------------------------------------------------------------------------
  // Coarse sample rounding: floor((sum + 4) / 8) limited to 10 bits
  // ---------------------------------------------------------------------------
  function automatic coarse_sample_t coarse_of(input part_t part);
    logic signed [PART_SUM_W:0] rounded;
    logic signed [         9:0] limited;
    rounded = ($signed({part.total[PART_SUM_W-1], part.total}) + 14'sd4) >>> 3;
    if (rounded > 14'sd511) begin
      limited = 10'sd511;
    end else if (rounded < -14'sd512) begin
      limited = -10'sd512;
    end else begin
      limited = rounded[9:0];
    end
    return {limited, part.count};
  endfunction

endpackage
