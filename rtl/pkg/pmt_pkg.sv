// =============================================================================
// pmt_pkg.sv : sizes, formats and configuration types
// =============================================================================

package pmt_pkg;

  // ---------------------------------------------------------------------------
  // Build sizes
  // ---------------------------------------------------------------------------
  // PMT_SIZE_REDUCED: simulation and layout size
  // PMT_SIZE_THROUGHPUT: full per-beam size with fewer beams
`ifdef PMT_SIZE_REDUCED
  localparam int NUM_BEAMS         = 4;
  localparam int NUM_CHANNELS      = 256;
  localparam int NUM_FINE_TRIALS   = 128;
`elsif PMT_SIZE_THROUGHPUT
  localparam int NUM_BEAMS         = 4;
  localparam int NUM_CHANNELS      = 1024;
  localparam int NUM_FINE_TRIALS   = 1024;
`else
  localparam int NUM_BEAMS         = 32;
  localparam int NUM_CHANNELS      = 1024;
  localparam int NUM_FINE_TRIALS   = 1024;
`endif

  // ---------------------------------------------------------------------------
  // Derived sizes
  // ---------------------------------------------------------------------------
  localparam int CHANNELS_PER_PACKET = 256;
  localparam int CHANNEL_BLOCKS      = NUM_CHANNELS / CHANNELS_PER_PACKET;
  localparam int SUBBAND_CHANNELS    = 32;
  localparam int NUM_SUBBANDS        = NUM_CHANNELS / SUBBAND_CHANNELS;
  localparam int MAX_COARSE_TRIALS   = 128;
  localparam int TRIALS_PER_GROUP    = 8;
  localparam int NUM_GROUPS          = NUM_FINE_TRIALS / TRIALS_PER_GROUP;
  localparam int BLOCK_SPECTRA       = 32;
  localparam int MAX_SWEEP           = 2 * (NUM_FINE_TRIALS - 1);
  localparam int MAX_DELAY_BLOCKS    = (MAX_SWEEP + BLOCK_SPECTRA - 1) / BLOCK_SPECTRA;
  localparam int ROB_WINDOW          = 16;
  localparam int POOL_BUFFERS        = NUM_BEAMS * (ROB_WINDOW + 1);
  localparam int INPUT_RING_BLOCKS   = 8;
  localparam int SUBBAND_RING_BLOCKS = MAX_DELAY_BLOCKS + 8;
  localparam int NUM_BOX_WIDTHS      = 7;
  localparam int MAX_BOX_WIDTH       = 64;
  localparam int OPEN_CLUSTERS       = 16;
  localparam int BINDING_ENTRIES     = 16;
  localparam int COINCIDENCE_BLOCKS  = 4;

  // ---------------------------------------------------------------------------
  // Field widths
  // ---------------------------------------------------------------------------
  localparam int BEAM_W          = (NUM_BEAMS > 1) ? $clog2(NUM_BEAMS) : 1;
  localparam int SEQ_W           = 32;
  localparam int BLOCK_W         = SEQ_W - $clog2(BLOCK_SPECTRA);
  localparam int SAMPLE_INDEX_W  = $clog2(BLOCK_SPECTRA);
  localparam int CHANNEL_W       = $clog2(NUM_CHANNELS);
  localparam int CHANNEL_BLOCK_W = (CHANNEL_BLOCKS > 1) ? $clog2(CHANNEL_BLOCKS) : 1;
  localparam int SUBBAND_W       = $clog2(NUM_SUBBANDS);
  localparam int COARSE_TRIAL_W  = $clog2(MAX_COARSE_TRIALS);
  localparam int FINE_TRIAL_W    = $clog2(NUM_FINE_TRIALS);
  localparam int GROUP_W         = $clog2(NUM_GROUPS);
  localparam int BUFFER_W        = $clog2(POOL_BUFFERS);
  localparam int WIDTH_INDEX_W   = 3;
  localparam int SNR_W           = 16;
  localparam int SNR_FRAC_BITS   = 7;
  localparam int FRACTION_W      = 8;
  localparam int DRAM_ADDR_W     = 40;
  localparam int DRAM_DATA_W     = 256;
  localparam int DRAM_ID_W       = 2;
  localparam int HOST_ADDR_W     = 64;
  localparam int HOST_DATA_W     = 128;
  localparam int CSR_ADDR_W      = 16;
  localparam int CSR_DATA_W      = 32;
  localparam int MAC_DATA_W      = 64;
  localparam int TRIGGER_DATA_W  = 64;

  // Payload words per packet on the 64-bit packet interface
  localparam int PACKET_WORDS    = CHANNELS_PER_PACKET / 8;
  // 256-bit DRAM beats per normalized spectrum
  localparam int SPECTRUM_BEATS  = NUM_CHANNELS / 32;

  typedef logic [BEAM_W-1:0]          beam_t;
  typedef logic [SEQ_W-1:0]           seq_t;
  typedef logic [BLOCK_W-1:0]         block_t;
  typedef logic [SAMPLE_INDEX_W-1:0]  sample_index_t;
  typedef logic [BUFFER_W-1:0]        buffer_t;
  typedef logic [CHANNEL_BLOCK_W-1:0] channel_block_t;
  typedef logic [SUBBAND_W-1:0]       subband_t;
  typedef logic [COARSE_TRIAL_W-1:0]  coarse_trial_t;
  typedef logic [FINE_TRIAL_W-1:0]    fine_trial_t;
  typedef logic [WIDTH_INDEX_W-1:0]   width_index_t;
  typedef logic signed [SNR_W-1:0]    snr_t;

  // ---------------------------------------------------------------------------
  // Sample formats
  // ---------------------------------------------------------------------------
  // Normalized sample: signed 8 bits, -128 is the flag code
  typedef logic signed [7:0] norm_sample_t;
  localparam norm_sample_t NORM_FLAG = 8'sh80;

  // Coarse sample: subband sum / 8 rounded, count of valid channels
  typedef struct packed {
    logic signed [9:0] sum;
    logic [5:0]        count;
  } coarse_sample_t;
  localparam logic [5:0] COARSE_INVALID_COUNT = 6'd63;

  // Fine sample: sum over subbands, valid channel count, invalid mark
  typedef struct packed {
    logic               invalid;
    logic [10:0]        count;
    logic signed [14:0] sum;
  } fine_sample_t;

  // ---------------------------------------------------------------------------
  // Tokens
  // ---------------------------------------------------------------------------
  // Spectrum slot leaving the reorder window
  typedef struct packed {
    beam_t                     beam;
    seq_t                      seq;
    logic                      epoch_start;
    logic                      bank;
    logic                      has_buffer;
    buffer_t                   buffer;
    logic [CHANNEL_BLOCKS-1:0] present;
  } slot_token_t;

  // Beam-block token passed between the block-paced units
  typedef struct packed {
    beam_t  beam;
    block_t block;
    logic   bank;
    logic   epoch_start;
  } block_token_t;

  // ---------------------------------------------------------------------------
  // Candidate record (32 bytes, byte 0 in bits 7:0)
  // ---------------------------------------------------------------------------
  localparam int RECORD_W = 256;

  // Records the host ring FIFO holds, each lent to its source as a credit
  localparam int RECORD_CREDITS  = 16;
  localparam int CREDIT_RETURN_W = 2;

  typedef struct packed {
    logic [15:0] record_sequence;
    logic [15:0] member_count;
    logic [15:0] drop_count;
    logic [15:0] coincidence_count;
    logic [7:0]  flags;
    logic [7:0]  min_valid_fraction;
    logic [7:0]  width_index;
    logic [7:0]  beam;
    logic [15:0] snr;
    logic [15:0] trial_last;
    logic [15:0] trial_first;
    logic [15:0] peak_trial;
    logic [31:0] end_seq;
    logic [31:0] start_seq;
    logic [31:0] peak_seq;
  } record_t;

  localparam int RECORD_FLAG_CONTINUATION  = 0;
  localparam int RECORD_FLAG_VETOED        = 1;
  localparam int RECORD_FLAG_TRIGGERED     = 2;
  localparam int RECORD_FLAG_SATURATED     = 3;
  localparam int RECORD_FLAG_TABLE_FULL    = 4;
  localparam int RECORD_FLAG_DROPS         = 5;
  localparam int RECORD_FLAG_COUNT_UNKNOWN = 6;

  // Chain number beside a record: the record_sequence of the chain's head
  typedef logic [15:0] chain_t;

  // ---------------------------------------------------------------------------
  // Trigger offer from clustering
  // ---------------------------------------------------------------------------
  typedef struct packed {
    beam_t        beam;
    seq_t         peak_seq;
    fine_trial_t  peak_trial;
    width_index_t width_index;
    snr_t         snr;
  } trigger_offer_t;

  // Boxcar running sums and statistics formats
  localparam int BOX_SUM_W           = 21;
  localparam int BOX_COUNT_W         = 17;
  localparam int BOX_BAD_W           = 7;
  localparam int MEAN_FRAC_BITS      = 11;
  localparam int VARIANCE_FRAC_BITS  = 8;
  localparam int VARIANCE_MIN        = 16;

  typedef logic signed [BOX_SUM_W-1:0] box_sum_t;
  typedef logic [BOX_COUNT_W-1:0]      box_count_t;
  typedef logic [BOX_BAD_W-1:0]        box_bad_t;
  typedef logic signed [15:0]          box_mean_t;
  typedef logic [15:0]                 box_variance_t;
  typedef logic [1:0]                  box_hold_t;

  // Open-cluster slot of clustering, saved and restored per beam
  typedef enum logic [1:0] {
    CLUSTER_FREE   = 2'd0,
    CLUSTER_OPEN   = 2'd1,
    CLUSTER_CLOSED = 2'd2
  } cluster_state_t;

  typedef struct packed {
    cluster_state_t        state;
    logic                  continuation;
    seq_t                  start_seq;
    seq_t                  end_seq;
    seq_t                  peak_seq;
    fine_trial_t           trial_first;
    fine_trial_t           trial_last;
    fine_trial_t           peak_trial;
    width_index_t          width_index;
    snr_t                  snr;
    logic [15:0]           member_count;
    logic [FRACTION_W-1:0] min_fraction;
    chain_t                chain;
  } cluster_t;

  // Above-threshold event prepared for the cluster match
  typedef struct packed {
    seq_t                  peak_seq;
    seq_t                  start_seq;
    seq_t                  start_limit;
    seq_t                  end_limit;
    fine_trial_t           trial;
    logic signed [17:0]    trial_low;
    logic signed [17:0]    trial_high;
    width_index_t          width_index;
    snr_t                  snr;
    logic [FRACTION_W-1:0] fraction;
  } cluster_event_t;

  // Coincidence-map mark of one above-threshold event
  typedef struct packed {
    beam_t       beam;
    seq_t        seq;
    fine_trial_t trial;
  } event_mark_t;

  // ---------------------------------------------------------------------------
  // Error log
  // ---------------------------------------------------------------------------
  typedef enum logic [3:0] {
    UNIT_ING = 4'd1,
    UNIT_ROB = 4'd2,
    UNIT_NRM = 4'd3,
    UNIT_MEM = 4'd4,
    UNIT_SB1 = 4'd5,
    UNIT_SB2 = 4'd6,
    UNIT_BOX = 4'd7,
    UNIT_CND = 4'd8,
    UNIT_COI = 4'd9,
    UNIT_DMA = 4'd10,
    UNIT_CSR = 4'd11
  } unit_id_t;

  typedef struct packed {
    unit_id_t    unit;
    logic [7:0]  code;
    logic [7:0]  beam;
    logic [31:0] info;
  } log_event_t;

  localparam int COUNTER_ID_W = 8;

  // ECC reports of one cycle, summed over the RAMs of a unit
  localparam int SCRUB_COUNT_W = 7;
  typedef logic [SCRUB_COUNT_W-1:0] scrub_count_t;

  // Ingest counter ids, also its log codes and frame outcomes
  typedef enum logic [3:0] {
    ING_ACCEPTED          = 4'd0,
    ING_TRUNCATED         = 4'd1,
    ING_FCS               = 4'd2,
    ING_LENGTH            = 4'd3,
    ING_DESTINATION_MAC   = 4'd4,
    ING_ETHERTYPE         = 4'd5,
    ING_VID_RESERVED      = 4'd6,
    ING_IP_HEADER         = 4'd7,
    ING_IP_CHECKSUM       = 4'd8,
    ING_IP_DESTINATION    = 4'd9,
    ING_UDP               = 4'd10,
    ING_BEAMFORMER_HEADER = 4'd11,
    ING_ADMISSION         = 4'd12,
    ING_SOURCE_MOVE       = 4'd13,
    ING_LOG_LOST          = 4'd14
  } ing_event_t;

  // Normalization counter ids
  typedef enum logic [3:0] {
    NRM_SPECTRA           = 4'd0,
    NRM_NO_BUFFER         = 4'd1,
    NRM_MISSING_BLOCKS    = 4'd2,
    NRM_NO_VALID_CHANNELS = 4'd3,
    NRM_READ_ERROR        = 4'd4,
    NRM_STATISTICS_ECC    = 4'd5,
    NRM_BUFFER_ECC        = 4'd6,
    NRM_EPOCH_CLEAR       = 4'd7,
    NRM_LOG_LOST          = 4'd8
  } nrm_event_t;

  // Normalization log codes
  localparam logic [7:0] NRM_LOG_STATISTICS_ECC = 8'd1;
  localparam logic [7:0] NRM_LOG_READ_ERROR     = 8'd2;
  localparam logic [7:0] NRM_LOG_BUFFER_ECC     = 8'd3;

  // ---------------------------------------------------------------------------
  // Configuration
  // ---------------------------------------------------------------------------
  // Network settings and bindings apply at once
  typedef struct packed {
    logic        valid;
    logic [11:0] vid;
    logic [47:0] source_mac;
    logic [7:0]  beam_first;
    logic [7:0]  beam_last;
  } binding_t;

  typedef struct packed {
    logic [47:0] station_mac;
    logic [31:0] station_ip;
    logic [15:0] udp_port;
    logic [11:0] port_vid;
  } cfg_network_t;

  // Reorder window
  typedef struct packed {
    logic [15:0] max_jump;
    logic [31:0] beam_timeout;
    logic [3:0]  resync_beams;
  } cfg_reorder_t;

  // Normalization
  typedef struct packed {
    logic [3:0]  mean_shift;
    logic [3:0]  variance_shift;
    logic [6:0]  clip_level;
    logic        zero_dm_enable;
    logic [31:0] initial_variance;
    logic [NUM_CHANNELS-1:0] channel_mask;
  } cfg_normalize_t;

  // DRAM geometry
  typedef struct packed {
    logic [DRAM_ADDR_W-1:0] input_ring_base;
    logic [DRAM_ADDR_W-1:0] subband_ring_base;
    logic [7:0]             subband_ring_blocks;
    logic [7:0]             max_delay_blocks;
    logic [15:0]            response_timeout;
  } cfg_memory_t;

  // Detection
  typedef struct packed {
    snr_t        candidate_threshold;
    snr_t        trigger_threshold;
    logic [7:0]  min_valid_fraction;
    logic [3:0]  baseline_shift;
    logic [1:0]  hold_limit;
    logic [15:0] cluster_trial_gap;
    logic [7:0]  cluster_time_gap;
    logic [15:0] mean_reset;
    logic [15:0] variance_reset;
  } cfg_detect_t;

  // Coincidence and output
  typedef struct packed {
    logic [7:0]  veto_beams;
    logic [31:0] decide_deadline;
    logic [15:0] trigger_holdoff;
    logic [1:0]  time_shift;
    logic [3:0]  trial_shift;
    logic [HOST_ADDR_W-1:0] ring_base;
    logic [31:0] ring_entries;
    logic [15:0] interrupt_coalesce_count;
    logic [31:0] interrupt_coalesce_cycles;
  } cfg_output_t;

  // Search settings travel in two banks selected by the token bank bit
  typedef struct packed {
    cfg_normalize_t normalize;
    cfg_detect_t    detect;
  } cfg_search_t;

endpackage
