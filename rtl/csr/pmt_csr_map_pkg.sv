// =============================================================================
// pmt_csr_map_pkg.sv : register offsets, fields and reset values
// =============================================================================

package pmt_csr_map_pkg;
  import pmt_pkg::*;

  // ---------------------------------------------------------------------------
  // Identification and global
  // ---------------------------------------------------------------------------
  localparam logic [15:0] PMT_REG_ID = 16'h0000;
  localparam logic [15:0] PMT_REG_VERSION = 16'h0004;
  localparam logic [15:0] PMT_REG_BUILD = 16'h0008;
  localparam logic [15:0] PMT_REG_SCRATCH = 16'h000C;
  localparam logic [15:0] PMT_REG_STATUS = 16'h0010;
  localparam logic [15:0] PMT_REG_SCRUB_INTERVAL = 16'h0014;

  // ---------------------------------------------------------------------------
  // Interrupts
  // ---------------------------------------------------------------------------
  localparam logic [15:0] PMT_REG_IRQ_STATUS = 16'h0020;
  localparam logic [15:0] PMT_REG_IRQ_ENABLE = 16'h0024;
  localparam logic [15:0] PMT_REG_IRQ_PENDING = 16'h0028;
  localparam logic [15:0] PMT_REG_IRQ_FORCE = 16'h002C;

  // ---------------------------------------------------------------------------
  // Commit and measurement
  // ---------------------------------------------------------------------------
  localparam logic [15:0] PMT_REG_COMMIT_CONTROL = 16'h0030;
  localparam logic [15:0] PMT_REG_COMMIT_BLOCK = 16'h0034;
  localparam logic [15:0] PMT_REG_MEASURE_CONTROL = 16'h0040;
  localparam logic [15:0] PMT_REG_MEASURE_CYCLES = 16'h0044;
  localparam logic [15:0] PMT_REG_MEASURE_BUSY = 16'h0048;

  // ---------------------------------------------------------------------------
  // Network
  // ---------------------------------------------------------------------------
  localparam logic [15:0] PMT_REG_NET_MAC_LOW = 16'h0080;
  localparam logic [15:0] PMT_REG_NET_MAC_HIGH = 16'h0084;
  localparam logic [15:0] PMT_REG_NET_IP = 16'h0088;
  localparam logic [15:0] PMT_REG_NET_UDP_PORT = 16'h008C;
  localparam logic [15:0] PMT_REG_NET_PORT_VID = 16'h0090;

  // ---------------------------------------------------------------------------
  // Reorder window
  // ---------------------------------------------------------------------------
  localparam logic [15:0] PMT_REG_ROB_MAX_JUMP = 16'h00A0;
  localparam logic [15:0] PMT_REG_ROB_BEAM_TIMEOUT = 16'h00A4;
  localparam logic [15:0] PMT_REG_ROB_RESYNC_BEAMS = 16'h00A8;

  // ---------------------------------------------------------------------------
  // DRAM geometry
  // ---------------------------------------------------------------------------
  localparam logic [15:0] PMT_REG_MEM_INPUT_BASE_LOW = 16'h00C0;
  localparam logic [15:0] PMT_REG_MEM_INPUT_BASE_HIGH = 16'h00C4;
  localparam logic [15:0] PMT_REG_MEM_SUBBAND_BASE_LOW = 16'h00C8;
  localparam logic [15:0] PMT_REG_MEM_SUBBAND_BASE_HIGH = 16'h00CC;
  localparam logic [15:0] PMT_REG_MEM_RING_BLOCKS = 16'h00D0;
  localparam logic [15:0] PMT_REG_MEM_RESPONSE_TIMEOUT = 16'h00D4;

  // ---------------------------------------------------------------------------
  // Coincidence and host ring
  // ---------------------------------------------------------------------------
  localparam logic [15:0] PMT_REG_OUT_VETO_BEAMS = 16'h0100;
  localparam logic [15:0] PMT_REG_OUT_DECIDE_DEADLINE = 16'h0104;
  localparam logic [15:0] PMT_REG_OUT_TRIGGER_HOLDOFF = 16'h0108;
  localparam logic [15:0] PMT_REG_OUT_COINCIDENCE_BINS = 16'h010C;
  localparam logic [15:0] PMT_REG_RING_BASE_LOW = 16'h0120;
  localparam logic [15:0] PMT_REG_RING_BASE_HIGH = 16'h0124;
  localparam logic [15:0] PMT_REG_RING_ENTRIES = 16'h0128;
  localparam logic [15:0] PMT_REG_RING_PRODUCER = 16'h012C;
  localparam logic [15:0] PMT_REG_RING_CONSUMER = 16'h0130;
  localparam logic [15:0] PMT_REG_RING_COALESCE_COUNT = 16'h0134;
  localparam logic [15:0] PMT_REG_RING_COALESCE_CYCLES = 16'h0138;

  // ---------------------------------------------------------------------------
  // Counters and error log
  // ---------------------------------------------------------------------------
  localparam logic [15:0] PMT_REG_COUNTER_INDEX = 16'h0140;
  localparam logic [15:0] PMT_REG_COUNTER_DATA = 16'h0144;
  localparam logic [15:0] PMT_REG_COUNTER_LOST = 16'h0148;
  localparam logic [15:0] PMT_REG_LOG_STATUS = 16'h0160;
  localparam logic [15:0] PMT_REG_LOG_HEAD = 16'h0164;
  localparam logic [15:0] PMT_REG_LOG_INFO = 16'h0168;
  localparam logic [15:0] PMT_REG_LOG_POP = 16'h016C;
  localparam logic [15:0] PMT_REG_LOG_OVERFLOW = 16'h0170;

  // ---------------------------------------------------------------------------
  // Table loading
  // ---------------------------------------------------------------------------
  localparam logic [15:0] PMT_REG_PLAN_PAGE = 16'h0180;
  localparam logic [15:0] PMT_REG_DELAY_PAGE = 16'h0184;
  localparam logic [15:0] PMT_REG_PLAN_COST = 16'h0188;
  localparam logic [15:0] PMT_REG_DELAY_COST = 16'h018C;
  localparam logic [15:0] PMT_PLAN_WINDOW = 16'h8000;
  localparam logic [15:0] PMT_DELAY_WINDOW = 16'hC000;
  localparam logic [15:0] PMT_WINDOW_SIZE = 16'h4000;

  // ---------------------------------------------------------------------------
  // Search settings, two banks
  // ---------------------------------------------------------------------------
  localparam logic [15:0] PMT_REG_SEARCH_BANK0 = 16'h0200;
  localparam logic [15:0] PMT_REG_SEARCH_BANK1 = 16'h0220;
  localparam logic [15:0] PMT_SEARCH_BANK_STRIDE = 16'h0020;
  localparam logic [15:0] PMT_SEARCH_NORMALIZE = 16'h0000;
  localparam logic [15:0] PMT_SEARCH_THRESHOLDS = 16'h0004;
  localparam logic [15:0] PMT_SEARCH_DETECT = 16'h0008;
  localparam logic [15:0] PMT_SEARCH_CLUSTER = 16'h000C;
  localparam logic [15:0] PMT_SEARCH_INITIAL_VARIANCE = 16'h0010;
  localparam logic [15:0] PMT_SEARCH_DETECT_RESET = 16'h0014;

  // Channel mask, NUM_CHANNELS / 32 words per bank
  localparam logic [15:0] PMT_REG_CHANNEL_MASK0 = 16'h0600;
  localparam logic [15:0] PMT_REG_CHANNEL_MASK1 = 16'h0680;
  localparam logic [15:0] PMT_CHANNEL_MASK_STRIDE = 16'h0080;

  // ---------------------------------------------------------------------------
  // Binding table
  // ---------------------------------------------------------------------------
  localparam logic [15:0] PMT_REG_BINDING0 = 16'h0400;
  localparam logic [15:0] PMT_BINDING_STRIDE = 16'h0010;
  localparam logic [15:0] PMT_BINDING_MAC_LOW = 16'h0000;
  localparam logic [15:0] PMT_BINDING_MAC_HIGH = 16'h0004;
  localparam logic [15:0] PMT_BINDING_VID = 16'h0008;
  localparam logic [15:0] PMT_BINDING_BEAMS = 16'h000C;

  // ---------------------------------------------------------------------------
  // Field masks and shifts
  // ---------------------------------------------------------------------------
  localparam logic [31:0] PMT_ID_VALUE = 32'h504D_5446;
  localparam logic [31:0] PMT_VERSION_VALUE = 32'h0001_0000;

  localparam logic [31:0] PMT_BUILD_BEAMS_MASK = 32'h0000_00FF;
  localparam logic [31:0] PMT_BUILD_SUBBANDS_MASK = 32'h0000_FF00;
  localparam logic [31:0] PMT_BUILD_SUBBANDS_SHIFT = 32'd8;
  localparam logic [31:0] PMT_BUILD_GROUPS_MASK = 32'h00FF_0000;
  localparam logic [31:0] PMT_BUILD_GROUPS_SHIFT = 32'd16;
  localparam logic [31:0] PMT_BUILD_COINCIDENCE = 32'h0100_0000;
  localparam logic [31:0] PMT_BUILD_ZERO_DM = 32'h0200_0000;

  localparam logic [31:0] PMT_STATUS_FATAL = 32'h0000_0001;
  localparam logic [31:0] PMT_STATUS_COMMIT_PENDING = 32'h0000_0002;
  localparam logic [31:0] PMT_STATUS_CURRENT_BANK = 32'h0000_0004;
  localparam logic [31:0] PMT_STATUS_COUNTERS_READY = 32'h0000_0008;
  localparam logic [31:0] PMT_STATUS_PLAN_BUSY = 32'h0000_0010;
  localparam logic [31:0] PMT_STATUS_DELAY_BUSY = 32'h0000_0020;
  localparam logic [31:0] PMT_STATUS_PLAN_ERROR = 32'h0000_0040;
  localparam logic [31:0] PMT_STATUS_DELAY_ERROR = 32'h0000_0080;
  localparam logic [31:0] PMT_STATUS_READY = 32'h0000_0100;
  localparam logic [31:0] PMT_STATUS_BANK_BUSY = 32'h0000_0200;

  localparam logic [31:0] PMT_IRQ_RECORDS = 32'h0000_0001;
  localparam logic [31:0] PMT_IRQ_LOG = 32'h0000_0002;
  localparam logic [31:0] PMT_IRQ_LOG_OVERFLOW = 32'h0000_0004;
  localparam logic [31:0] PMT_IRQ_FATAL = 32'h0000_0008;
  localparam logic [31:0] PMT_IRQ_COMMIT = 32'h0000_0010;
  localparam logic [31:0] PMT_IRQ_TABLE_ERROR = 32'h0000_0020;
  localparam logic [31:0] PMT_IRQ_ECC = 32'h0000_0040;
  localparam logic [31:0] PMT_IRQ_REJECT = 32'h0000_0080;
  localparam logic [31:0] PMT_IRQ_ALL = 32'h0000_00FF;

  localparam logic [31:0] PMT_COMMIT_START = 32'h0000_0001;
  localparam logic [31:0] PMT_COMMIT_NEW_EPOCH = 32'h0000_0002;
  localparam logic [31:0] PMT_COMMIT_CURRENT_BANK = 32'h0000_0004;
  localparam logic [31:0] PMT_COMMIT_BLOCK_MASK = 32'h07FF_FFFF;

  localparam logic [31:0] PMT_MEASURE_RUN = 32'h0000_0001;
  localparam logic [31:0] PMT_MEASURE_CLEAR = 32'h0000_0002;

  localparam logic [31:0] PMT_NET_MAC_HIGH_MASK = 32'h0000_FFFF;
  localparam logic [31:0] PMT_NET_UDP_PORT_MASK = 32'h0000_FFFF;
  localparam logic [31:0] PMT_NET_PORT_VID_MASK = 32'h0000_0FFF;

  localparam logic [31:0] PMT_ROB_MAX_JUMP_MASK = 32'h0000_FFFF;
  localparam logic [31:0] PMT_ROB_RESYNC_BEAMS_MASK = 32'h0000_000F;

  localparam logic [31:0] PMT_MEM_BASE_HIGH_MASK = 32'h0000_00FF;
  localparam logic [31:0] PMT_MEM_RING_SLOTS_MASK = 32'h0000_00FF;
  localparam logic [31:0] PMT_MEM_MAX_DELAY_MASK = 32'h0000_FF00;
  localparam logic [31:0] PMT_MEM_MAX_DELAY_SHIFT = 32'd8;
  localparam logic [31:0] PMT_MEM_RESPONSE_TIMEOUT_MASK = 32'h0000_FFFF;

  localparam logic [31:0] PMT_OUT_VETO_BEAMS_MASK = 32'h0000_00FF;
  localparam logic [31:0] PMT_OUT_TRIGGER_HOLDOFF_MASK = 32'h0000_FFFF;
  localparam logic [31:0] PMT_OUT_TIME_SHIFT_MASK = 32'h0000_0003;
  localparam logic [31:0] PMT_OUT_TRIAL_SHIFT_MASK = 32'h0000_0F00;
  localparam logic [31:0] PMT_OUT_TRIAL_SHIFT_SHIFT = 32'd8;
  localparam logic [31:0] PMT_RING_BASE_LOW_MASK = 32'hFFFF_FFE0;
  localparam logic [31:0] PMT_RING_COALESCE_COUNT_MASK = 32'h0000_FFFF;

  localparam logic [31:0] PMT_COUNTER_BEAM_MASK = 32'h0000_00FF;
  localparam logic [31:0] PMT_COUNTER_ID_MASK = 32'h0000_1F00;
  localparam logic [31:0] PMT_COUNTER_ID_SHIFT = 32'd8;
  localparam logic [31:0] PMT_COUNTER_UNIT_MASK = 32'h000F_0000;
  localparam logic [31:0] PMT_COUNTER_UNIT_SHIFT = 32'd16;
  localparam logic [31:0] PMT_COUNTER_AUTO_INCREMENT = 32'h8000_0000;

  localparam logic [31:0] PMT_LOG_COUNT_MASK = 32'h0000_FFFF;
  localparam logic [31:0] PMT_LOG_BEAM_MASK = 32'h0000_00FF;
  localparam logic [31:0] PMT_LOG_CODE_MASK = 32'h0000_FF00;
  localparam logic [31:0] PMT_LOG_CODE_SHIFT = 32'd8;
  localparam logic [31:0] PMT_LOG_UNIT_MASK = 32'h000F_0000;
  localparam logic [31:0] PMT_LOG_UNIT_SHIFT = 32'd16;
  localparam logic [31:0] PMT_LOG_VALID = 32'h8000_0000;

  localparam logic [31:0] PMT_PAGE_MASK = 32'h0000_000F;

  localparam logic [31:0] PMT_NORMALIZE_MEAN_SHIFT_MASK = 32'h0000_000F;
  localparam logic [31:0] PMT_NORMALIZE_VARIANCE_SHIFT_MASK = 32'h0000_00F0;
  localparam logic [31:0] PMT_NORMALIZE_VARIANCE_SHIFT_SHIFT = 32'd4;
  localparam logic [31:0] PMT_NORMALIZE_CLIP_MASK = 32'h0000_7F00;
  localparam logic [31:0] PMT_NORMALIZE_CLIP_SHIFT = 32'd8;
  localparam logic [31:0] PMT_NORMALIZE_ZERO_DM = 32'h0001_0000;
  localparam logic [31:0] PMT_THRESHOLD_CANDIDATE_MASK = 32'h0000_FFFF;
  localparam logic [31:0] PMT_THRESHOLD_TRIGGER_MASK = 32'hFFFF_0000;
  localparam logic [31:0] PMT_THRESHOLD_TRIGGER_SHIFT = 32'd16;
  localparam logic [31:0] PMT_DETECT_MIN_FRACTION_MASK = 32'h0000_00FF;
  localparam logic [31:0] PMT_DETECT_BASELINE_SHIFT_MASK = 32'h0000_0F00;
  localparam logic [31:0] PMT_DETECT_BASELINE_SHIFT_SHIFT = 32'd8;
  localparam logic [31:0] PMT_DETECT_HOLD_LIMIT_MASK = 32'h0000_3000;
  localparam logic [31:0] PMT_DETECT_HOLD_LIMIT_SHIFT = 32'd12;
  localparam logic [31:0] PMT_CLUSTER_TRIAL_GAP_MASK = 32'h0000_FFFF;
  localparam logic [31:0] PMT_CLUSTER_TIME_GAP_MASK = 32'h00FF_0000;
  localparam logic [31:0] PMT_CLUSTER_TIME_GAP_SHIFT = 32'd16;
  localparam logic [31:0] PMT_DETECT_MEAN_RESET_MASK = 32'h0000_FFFF;
  localparam logic [31:0] PMT_DETECT_VARIANCE_RESET_MASK = 32'hFFFF_0000;
  localparam logic [31:0] PMT_DETECT_VARIANCE_RESET_SHIFT = 32'd16;

  localparam logic [31:0] PMT_BINDING_MAC_HIGH_MASK = 32'h0000_FFFF;
  localparam logic [31:0] PMT_BINDING_VID_MASK = 32'h0000_0FFF;
  localparam logic [31:0] PMT_BINDING_BEAM_FIRST_MASK = 32'h0000_00FF;
  localparam logic [31:0] PMT_BINDING_BEAM_LAST_MASK = 32'h0000_FF00;
  localparam logic [31:0] PMT_BINDING_BEAM_LAST_SHIFT = 32'd8;
  localparam logic [31:0] PMT_BINDING_VALID = 32'h8000_0000;

  // ---------------------------------------------------------------------------
  // Counter addressing
  // ---------------------------------------------------------------------------
  localparam int COUNTER_UNITS = 11;
  localparam int COUNTERS_PER_UNIT = 32;
  localparam int LOCAL_COUNTER_W = $clog2(COUNTERS_PER_UNIT);
  localparam int BANK_DEPTH = COUNTERS_PER_UNIT * NUM_BEAMS;
  localparam int BANK_ADDR_W = $clog2(BANK_DEPTH);

  // Unit numbers of the counter index and the error log
  localparam logic [31:0] PMT_UNIT_ING = 32'd1;
  localparam logic [31:0] PMT_UNIT_ROB = 32'd2;
  localparam logic [31:0] PMT_UNIT_NRM = 32'd3;
  localparam logic [31:0] PMT_UNIT_MEM = 32'd4;
  localparam logic [31:0] PMT_UNIT_SB1 = 32'd5;
  localparam logic [31:0] PMT_UNIT_SB2 = 32'd6;
  localparam logic [31:0] PMT_UNIT_BOX = 32'd7;
  localparam logic [31:0] PMT_UNIT_CND = 32'd8;
  localparam logic [31:0] PMT_UNIT_COI = 32'd9;
  localparam logic [31:0] PMT_UNIT_DMA = 32'd10;
  localparam logic [31:0] PMT_UNIT_CSR = 32'd11;

  // Register block's own counter ids, all on beam 0
  localparam logic [31:0] PMT_CSR_COUNT_WRITE_REJECTED = 32'd0;
  localparam logic [31:0] PMT_CSR_COUNT_COMMIT_REJECTED = 32'd1;
  localparam logic [31:0] PMT_CSR_COUNT_PLAN_LOAD_ERROR = 32'd2;
  localparam logic [31:0] PMT_CSR_COUNT_DELAY_LOAD_ERROR = 32'd3;
  localparam logic [31:0] PMT_CSR_COUNT_ECC_CORRECTED = 32'd4;
  localparam logic [31:0] PMT_CSR_COUNT_ECC_UNCORRECTABLE = 32'd11;
  localparam logic [31:0] PMT_CSR_COUNT_COUNTER_RESTARTED = 32'd18;
  localparam logic [31:0] PMT_CSR_COUNT_COMMIT_DONE = 32'd19;
  localparam logic [31:0] PMT_CSR_COUNT_ECC_CORRECTED_COI = 32'd20;
  localparam logic [31:0] PMT_CSR_COUNT_ECC_UNCORRECTABLE_COI = 32'd21;

  // Register block's own log codes
  localparam logic [31:0] PMT_CSR_LOG_WRITE_REJECTED = 32'h01;
  localparam logic [31:0] PMT_CSR_LOG_COMMIT_REJECTED = 32'h02;
  localparam logic [31:0] PMT_CSR_LOG_TABLE_LOAD_ERROR = 32'h03;
  localparam logic [31:0] PMT_CSR_LOG_ECC_UNCORRECTABLE = 32'h04;
  localparam logic [31:0] PMT_CSR_LOG_COUNTER_RESTARTED = 32'h05;

  // Host ring counter ids (per beam) and log codes
  localparam logic [31:0] PMT_DMA_COUNT_RECORDS_WRITTEN = 32'd0;
  localparam logic [31:0] PMT_DMA_COUNT_DROP_RING_FULL = 32'd1;
  localparam logic [31:0] PMT_DMA_COUNT_DROP_FIFO_FULL = 32'd2;
  localparam logic [31:0] PMT_DMA_COUNT_DROP_DISABLED = 32'd3;
  localparam logic [31:0] PMT_DMA_COUNT_WRITE_ERROR = 32'd4;
  localparam logic [31:0] PMT_DMA_LOG_WRITE_ERROR = 32'h01;
  localparam logic [31:0] PMT_DMA_LOG_COUNT_LOST = 32'h02;

  // Coincidence counter ids (per beam) and log codes
  localparam logic [31:0] PMT_COI_COUNT_RECORDS_VETOED = 32'd0;
  localparam logic [31:0] PMT_COI_COUNT_TRIGGERS_SENT = 32'd1;
  localparam logic [31:0] PMT_COI_COUNT_TRIGGERS_HELD_OFF = 32'd2;
  localparam logic [31:0] PMT_COI_COUNT_TRIGGERS_DROPPED = 32'd3;
  localparam logic [31:0] PMT_COI_COUNT_MAP_ERRORS = 32'd4;
  localparam logic [31:0] PMT_COI_COUNT_MAP_STALE = 32'd5;
  localparam logic [31:0] PMT_COI_COUNT_RECORDS_LOST = 32'd6;
  localparam logic [31:0] PMT_COI_COUNT_BLOCKS_LATE = 32'd7;
  localparam logic [31:0] PMT_COI_COUNT_BLOCKS_DEADLINE = 32'd8;
  localparam logic [31:0] PMT_COI_COUNT_BLOCKS_FORCED = 32'd9;
  localparam logic [31:0] PMT_COI_COUNT_CHAIN_ERRORS = 32'd10;
  localparam logic [31:0] PMT_COI_COUNT_CHAINS_MISSING = 32'd11;
  localparam logic [31:0] PMT_COI_LOG_MAP_READ = 32'h01;
  localparam logic [31:0] PMT_COI_LOG_MAP_MARK = 32'h02;
  localparam logic [31:0] PMT_COI_LOG_RECORD_LOST = 32'h03;
  localparam logic [31:0] PMT_COI_LOG_CHAIN_READ = 32'h04;

  // Scrub ports in the order of the ECC counter ids
  localparam int SCRUB_PORTS = 7;

  // ---------------------------------------------------------------------------
  // Reset values
  // ---------------------------------------------------------------------------
  localparam logic [31:0] RESET_SCRUB_INTERVAL = 32'd1024;
  localparam logic [15:0] RESET_MAX_JUMP = 16'd128;
  localparam logic [31:0] RESET_BEAM_TIMEOUT = NUM_BEAMS * NUM_CHANNELS * 32;
  localparam logic [3:0] RESET_RESYNC_BEAMS = 4'd2;
  localparam logic [39:0] RESET_INPUT_RING_BASE = 40'd0;
  localparam logic [39:0] RESET_SUBBAND_RING_BASE  =
      40'(NUM_BEAMS * INPUT_RING_BLOCKS * BLOCK_SPECTRA * NUM_CHANNELS);
  localparam logic [7:0] RESET_SUBBAND_RING_BLOCKS = 8'(SUBBAND_RING_BLOCKS);
  localparam logic [7:0] RESET_MAX_DELAY_BLOCKS = 8'(MAX_DELAY_BLOCKS);
  localparam logic [15:0] RESET_RESPONSE_TIMEOUT = 16'h4000;
  localparam logic [7:0] RESET_VETO_BEAMS = 8'(NUM_BEAMS / 2);
  localparam logic [31:0] RESET_DECIDE_DEADLINE = NUM_BEAMS * NUM_CHANNELS * 64;
  localparam logic [15:0] RESET_TRIGGER_HOLDOFF = 16'd16;
  localparam logic [1:0] RESET_TIME_SHIFT = 2'd0;
  localparam logic [3:0] RESET_TRIAL_SHIFT = 4'd4;
  localparam logic [15:0] RESET_COALESCE_COUNT = 16'd8;
  localparam logic [31:0] RESET_COALESCE_CYCLES = 32'd4096;
  localparam logic [3:0] RESET_MEAN_SHIFT = 4'd6;
  localparam logic [3:0] RESET_VARIANCE_SHIFT = 4'd6;
  localparam logic [6:0] RESET_CLIP_LEVEL = 7'd127;
  localparam logic [15:0] RESET_CANDIDATE_THRESHOLD = 16'h0380;
  localparam logic [15:0] RESET_TRIGGER_THRESHOLD = 16'h0500;
  localparam logic [7:0] RESET_MIN_VALID_FRACTION = 8'd128;
  localparam logic [3:0] RESET_BASELINE_SHIFT = 4'd4;
  localparam logic [1:0] RESET_HOLD_LIMIT = 2'd0;
  localparam logic [15:0] RESET_CLUSTER_TRIAL_GAP = 16'd8;
  localparam logic [7:0] RESET_CLUSTER_TIME_GAP = 8'd8;
  localparam logic [31:0] RESET_INITIAL_VARIANCE = 32'h0100_0000;
  localparam logic [15:0] RESET_MEAN_RESET = 16'h0000;
  localparam logic [15:0] RESET_VARIANCE_RESET = 16'd1025;
  localparam int MASK_WORDS = NUM_CHANNELS / 32;

endpackage
