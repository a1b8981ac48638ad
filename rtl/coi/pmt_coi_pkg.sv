// =============================================================================
// pmt_coi_pkg.sv : sizes, types and cell address of pmt_coi
// =============================================================================

package pmt_coi_pkg;
  import pmt_pkg::*;
  import pmt_csr_map_pkg::*;

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------
  localparam int MAP_WORDS = 2048;
  localparam int MAP_ADDRESS_W = $clog2(MAP_WORDS);
  localparam int HOLD_DEPTH = 64 * NUM_BEAMS;
  localparam int HOLD_ADDRESS_W = $clog2(HOLD_DEPTH);
  localparam int HOLD_COUNT_W = HOLD_ADDRESS_W + 1;
  localparam int HOLD_MARGIN = 64;
  localparam int GROUP_DEPTH = 2 * NUM_BEAMS;
  localparam int GROUP_COUNT_W = $clog2(GROUP_DEPTH + 1);
  localparam int GROUP_RECORDS_W = 6;
  localparam int STAMP_W = 32;
  localparam int PREFETCH_DEPTH = 4;
  localparam int PREFETCH_COUNT_W = $clog2(PREFETCH_DEPTH + 1);
  localparam int COUNT_QUEUE_DEPTH = 16;
  localparam int COUNT_QUEUE_W = $clog2(COUNT_QUEUE_DEPTH + 1);
  localparam int CHAIN_QUEUE_DEPTH = 8;
  localparam int CHAIN_QUEUE_W = $clog2(CHAIN_QUEUE_DEPTH + 1);
  localparam int LOG_DEPTH = 4;
  localparam int CHAIN_ENTRIES = 64;
  localparam int CHAIN_INDEX_W = $clog2(CHAIN_ENTRIES);
  localparam int CHAIN_DEPTH = NUM_BEAMS * CHAIN_ENTRIES;
  localparam int CHAIN_ADDRESS_W = $clog2(CHAIN_DEPTH);

  localparam int MESSAGE_BEATS = 4;
  localparam int MESSAGE_W = MESSAGE_BEATS * TRIGGER_DATA_W;
  localparam int QUEUE_MESSAGES = 4;
  localparam int REACH_WINDOW = 16;
  localparam int CREDIT_WAIT = 1024;
  localparam int CREDIT_WAIT_W = $clog2(CREDIT_WAIT);
  localparam int CREDIT_W = $clog2(RECORD_CREDITS) + 2;
  localparam int MIN_TRIAL_SHIFT = (FINE_TRIAL_W > 6) ? FINE_TRIAL_W - 6 : 0;

  localparam logic [7:0] MESSAGE_FORMAT = 8'h01;

  // ---------------------------------------------------------------------------
  // Log codes and counters
  // ---------------------------------------------------------------------------
  localparam logic [7:0] LOG_MAP_READ = PMT_COI_LOG_MAP_READ[7:0];
  localparam logic [7:0] LOG_MAP_MARK = PMT_COI_LOG_MAP_MARK[7:0];
  localparam logic [7:0] LOG_RECORD_LOST = PMT_COI_LOG_RECORD_LOST[7:0];
  localparam logic [7:0] LOG_CHAIN_READ = PMT_COI_LOG_CHAIN_READ[7:0];

  localparam logic [COUNTER_ID_W-1:0] COUNT_RECORDS_VETOED =
      PMT_COI_COUNT_RECORDS_VETOED[COUNTER_ID_W-1:0];
  localparam logic [COUNTER_ID_W-1:0] COUNT_TRIGGERS_SENT =
      PMT_COI_COUNT_TRIGGERS_SENT[COUNTER_ID_W-1:0];
  localparam logic [COUNTER_ID_W-1:0] COUNT_TRIGGERS_HELD_OFF =
      PMT_COI_COUNT_TRIGGERS_HELD_OFF[COUNTER_ID_W-1:0];
  localparam logic [COUNTER_ID_W-1:0] COUNT_TRIGGERS_DROPPED =
      PMT_COI_COUNT_TRIGGERS_DROPPED[COUNTER_ID_W-1:0];
  localparam logic [COUNTER_ID_W-1:0] COUNT_MAP_ERRORS = PMT_COI_COUNT_MAP_ERRORS[COUNTER_ID_W-1:0];
  localparam logic [COUNTER_ID_W-1:0] COUNT_MAP_STALE = PMT_COI_COUNT_MAP_STALE[COUNTER_ID_W-1:0];
  localparam logic [COUNTER_ID_W-1:0] COUNT_RECORDS_LOST =
      PMT_COI_COUNT_RECORDS_LOST[COUNTER_ID_W-1:0];
  localparam logic [COUNTER_ID_W-1:0] COUNT_BLOCKS_LATE =
      PMT_COI_COUNT_BLOCKS_LATE[COUNTER_ID_W-1:0];
  localparam logic [COUNTER_ID_W-1:0] COUNT_BLOCKS_DEADLINE =
      PMT_COI_COUNT_BLOCKS_DEADLINE[COUNTER_ID_W-1:0];
  localparam logic [COUNTER_ID_W-1:0] COUNT_BLOCKS_FORCED =
      PMT_COI_COUNT_BLOCKS_FORCED[COUNTER_ID_W-1:0];
  localparam logic [COUNTER_ID_W-1:0] COUNT_CHAIN_ERRORS =
      PMT_COI_COUNT_CHAIN_ERRORS[COUNTER_ID_W-1:0];
  localparam logic [COUNTER_ID_W-1:0] COUNT_CHAINS_MISSING =
      PMT_COI_COUNT_CHAINS_MISSING[COUNTER_ID_W-1:0];

  // ---------------------------------------------------------------------------
  // Types
  // ---------------------------------------------------------------------------
  typedef logic [MAP_ADDRESS_W-1:0] map_address_t;
  typedef logic [CHAIN_ADDRESS_W-1:0] chain_address_t;

  typedef enum logic [1:0] {
    REASON_COMPLETE = 2'd0,
    REASON_LATE     = 2'd1,
    REASON_DEADLINE = 2'd2,
    REASON_FORCED   = 2'd3
  } reason_t;

  // Beam-block descriptor
  typedef struct packed {
    beam_t                      beam;
    block_t                     block;
    logic [GROUP_RECORDS_W-1:0] records;
    logic [STAMP_W-1:0]         stamp;
  } group_t;

  // Work item: a decided beam-block or one of its records
  typedef struct packed {
    logic    is_group;
    reason_t reason;
    logic    lost;
    beam_t   beam;
    block_t  block;
    record_t record;
  } item_t;

  typedef struct packed {
    logic [COUNTER_ID_W-1:0] counter;
    beam_t                   beam;
  } count_event_t;

  // ---------------------------------------------------------------------------
  // Cell address
  // ---------------------------------------------------------------------------
  // The position is the sequence without its block number above the slot
  // and without its two low bits
  function automatic map_address_t cell_address(
      input logic [SAMPLE_INDEX_W+1:2] position, input fine_trial_t trial,
      input logic [1:0] time_shift, input logic [3:0] trial_shift);
    logic [1:0] slot;
    logic [2:0] time_bin;
    logic [5:0] trial_bin;
    logic [3:0] shift;
    shift     = (trial_shift < 4'(MIN_TRIAL_SHIFT)) ? 4'(MIN_TRIAL_SHIFT) : trial_shift;
    slot      = position[SAMPLE_INDEX_W+1:SAMPLE_INDEX_W];
    time_bin  = position[SAMPLE_INDEX_W-1:2] >> time_shift;
    trial_bin = 6'(trial >> shift);
    return {slot, time_bin, trial_bin};
  endfunction

endpackage
