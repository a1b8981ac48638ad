// =============================================================================
// pmt_mem.sv : DRAM ring manager and AXI4 manager
// =============================================================================

// Occupancy outputs of the FIFOs that need none are left open
/* verilator lint_off PINCONNECTEMPTY */

module pmt_mem
  import pmt_pkg::*;
  import pmt_mem_pkg::*;
(
    input logic        clk,
    input logic        reset,
    input cfg_memory_t cfg_memory,

    // DRAM AXI4 manager
    output logic [    DRAM_ID_W-1:0] m_axi_dram_awid,
    output logic [  DRAM_ADDR_W-1:0] m_axi_dram_awaddr,
    output logic [              7:0] m_axi_dram_awlen,
    output logic [              2:0] m_axi_dram_awsize,
    output logic [              1:0] m_axi_dram_awburst,
    output logic                     m_axi_dram_awvalid,
    input  logic                     m_axi_dram_awready,
    output logic [  DRAM_DATA_W-1:0] m_axi_dram_wdata,
    output logic [DRAM_DATA_W/8-1:0] m_axi_dram_wstrb,
    output logic                     m_axi_dram_wlast,
    output logic                     m_axi_dram_wvalid,
    input  logic                     m_axi_dram_wready,
    input  logic [    DRAM_ID_W-1:0] m_axi_dram_bid,
    input  logic [              1:0] m_axi_dram_bresp,
    input  logic                     m_axi_dram_bvalid,
    output logic                     m_axi_dram_bready,
    output logic [    DRAM_ID_W-1:0] m_axi_dram_arid,
    output logic [  DRAM_ADDR_W-1:0] m_axi_dram_araddr,
    output logic [              7:0] m_axi_dram_arlen,
    output logic [              2:0] m_axi_dram_arsize,
    output logic [              1:0] m_axi_dram_arburst,
    output logic                     m_axi_dram_arvalid,
    input  logic                     m_axi_dram_arready,
    input  logic [    DRAM_ID_W-1:0] m_axi_dram_rid,
    input  logic [  DRAM_DATA_W-1:0] m_axi_dram_rdata,
    input  logic [              1:0] m_axi_dram_rresp,
    input  logic                     m_axi_dram_rlast,
    input  logic                     m_axi_dram_rvalid,
    output logic                     m_axi_dram_rready,

    // Clients
    pmt_spectrum_if.sink        spectrum,
    pmt_token_if.source         sb1_token,
    pmt_tile_read_if.manager    tile_read,
    pmt_series_write_if.manager series_write,
    pmt_token_if.sink           sb1_done,
    pmt_token_if.source         sb2_token,
    pmt_window_read_if.manager  window_read,
    pmt_token_if.sink           sb2_done,

           pmt_count_if.source count,
           pmt_log_if.source   log,
    output logic               fatal_error
);

  localparam int TAG_W = 8;
  localparam int SOURCES = 16;
  localparam int QUEUES = 5;

  // Substituted beats
  localparam logic [DRAM_DATA_W-1:0] TILE_FLAGGED_BEAT = {(DRAM_DATA_W / 8) {8'h80}};
  localparam logic [DRAM_DATA_W-1:0] WINDOW_FLAGGED_BEAT = '0;
  localparam logic [DRAM_DATA_W-1:0] WINDOW_INVALID_BEAT = {(DRAM_DATA_W / 16) {16'h003F}};

  // Read data stage and configuration event
  logic                   r_stage_valid;
  logic [  DRAM_ID_W-1:0] r_stage_id;
  logic [DRAM_DATA_W-1:0] r_stage_data;
  logic [            1:0] r_stage_resp;
  logic                   r_stage_last;
  logic                   config_event_taken;

  // ---------------------------------------------------------------------------
  // Configuration
  // ---------------------------------------------------------------------------
  logic [RING_SLOT_W-1:0] ring_blocks;
  logic [RING_SLOT_W-1:0] max_delay;
  logic [  PENDING_W-1:0] subband_lead;
  logic                   ring_ok;
  logic                   config_error;
  logic                   config_error_seen;
  logic [           15:0] timeout_cycles;
  logic                   delay_too_large;
  logic                   ring_in_range;
  logic [  RING_SLOT_W:0] lead_full;

  assign delay_too_large = {1'b0, cfg_memory.max_delay_blocks} + 9'd2 >
                           {1'b0, cfg_memory.subband_ring_blocks};
  assign ring_in_range   = cfg_memory.subband_ring_blocks >= 8'd2 &&
                           cfg_memory.subband_ring_blocks <= 8'(unsigned'(SUBBAND_RING_BLOCKS));
  assign lead_full = {1'b0, cfg_memory.subband_ring_blocks} - {1'b0, max_delay} - 9'd1;

  always_ff @(posedge clk) begin
    if (reset) begin
      ring_blocks       <= 8'd2;
      max_delay         <= '0;
      subband_lead      <= '0;
      ring_ok           <= 1'b0;
      config_error      <= 1'b0;
      config_error_seen <= 1'b0;
      timeout_cycles    <= '0;
    end else begin
      ring_blocks <= cfg_memory.subband_ring_blocks;
      ring_ok <= ring_in_range;
      max_delay      <= !delay_too_large ? cfg_memory.max_delay_blocks :
                        (cfg_memory.subband_ring_blocks >= 8'd2) ?
                        cfg_memory.subband_ring_blocks - 8'd2 : 8'd0;
      subband_lead   <= (lead_full[RING_SLOT_W] || !ring_in_range) ? '0 :
                        (lead_full > 9'(SUBBAND_LEAD_MAX)) ? PENDING_W'(SUBBAND_LEAD_MAX) :
                        PENDING_W'(lead_full);
      timeout_cycles <= cfg_memory.response_timeout;
      config_error <= !ring_in_range || delay_too_large;
      if (config_event_taken) begin
        config_error_seen <= 1'b1;
      end else if (!config_error) begin
        config_error_seen <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Fatal state
  // ---------------------------------------------------------------------------
  logic fatal_input;
  logic fatal_series;
  logic fatal_tile;
  logic fatal_window;

  always_ff @(posedge clk) begin
    if (reset) begin
      fatal_error <= 1'b0;
    end else if (fatal_input || fatal_series || fatal_tile || fatal_window) begin
      fatal_error <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Ring state shared between the parts
  // ---------------------------------------------------------------------------
  logic          [  INPUT_RING_BLOCKS-1:0] input_bad_slots    [NUM_BEAMS];
  logic                                    input_started      [NUM_BEAMS];
  block_t                                  input_block        [NUM_BEAMS];
  logic          [       INPUT_SLOT_W-1:0] input_slot         [NUM_BEAMS];
  logic                                    grant1_active      [NUM_BEAMS];
  block_t                                  grant1_block       [NUM_BEAMS];
  logic          [       INPUT_SLOT_W-1:0] grant1_slot        [NUM_BEAMS];
  seq_t                                    grant1_first_seq   [NUM_BEAMS];
  logic          [        RING_SLOT_W-1:0] series_slot        [NUM_BEAMS];
  logic                                    grant2_active      [NUM_BEAMS];
  block_t                                  grant2_block       [NUM_BEAMS];
  logic          [        RING_SLOT_W-1:0] grant2_slot        [NUM_BEAMS];
  block_t                                  grant2_first_block [NUM_BEAMS];
  logic          [SUBBAND_RING_BLOCKS-1:0] subband_bad_slots  [NUM_BEAMS];

  logic                                    readable_valid;
  logic                                    readable_ready;
  block_token_t                            readable_token;
  logic          [       INPUT_SLOT_W-1:0] readable_slot;
  sample_index_t                           readable_first;
  logic                                    subband_valid;
  logic                                    subband_ready;
  block_token_t                            subband_token;
  logic          [        RING_SLOT_W-1:0] subband_slot;
  logic                                    stage1_done_valid;
  beam_t                                   stage1_done_beam;
  logic                                    marker_valid;
  logic                                    marker_ready;
  block_token_t                            marker_token;
  logic          [        RING_SLOT_W-1:0] marker_slot;
  logic                                    bad_set_valid;
  beam_t                                   bad_set_beam;
  logic          [        RING_SLOT_W-1:0] bad_set_slot;

  // Events
  logic                                    source_valid       [  SOURCES];
  logic                                    source_ready       [  SOURCES];
  mem_event_t                              source_event       [  SOURCES];

  // Write channel requests
  logic                                    burst_valid        [        2];
  logic                                    burst_grant        [        2];
  logic          [        DRAM_ADDR_W-1:0] burst_address      [        2];
  logic          [                    7:0] burst_len          [        2];
  logic                                    writer_w_valid     [        2];
  logic                                    writer_w_ready     [        2];
  logic          [        DRAM_DATA_W-1:0] writer_w_data      [        2];
  logic                                    writer_w_last      [        2];
  logic                                    writer_b_valid     [        2];
  logic                                    writer_b_ready     [        2];
  logic                                    input_quarantined;
  logic                                    series_quarantined;

  // SECDED reports of the queues in RAM
  logic                                    queue_corrected    [   QUEUES];
  logic                                    queue_uncorrectable[   QUEUES];

  // ---------------------------------------------------------------------------
  // Input ring writer
  // ---------------------------------------------------------------------------
  pmt_mem_input_writer u_input_writer (
      .clk                (clk),
      .reset              (reset),
      .input_ring_base    (cfg_memory.input_ring_base[DRAM_ADDR_W-1:12]),
      .timeout_cycles     (timeout_cycles),
      .fatal              (fatal_error),
      .spectrum           (spectrum),
      .burst_valid        (burst_valid[0]),
      .burst_grant        (burst_grant[0]),
      .burst_address      (burst_address[0]),
      .burst_len          (burst_len[0]),
      .w_valid            (writer_w_valid[0]),
      .w_ready            (writer_w_ready[0]),
      .w_data             (writer_w_data[0]),
      .w_last             (writer_w_last[0]),
      .b_valid            (writer_b_valid[0]),
      .b_ready            (writer_b_ready[0]),
      .b_resp             (m_axi_dram_bresp),
      .b_present          (m_axi_dram_bvalid && m_axi_dram_bid == AXI_ID_INPUT),
      .stage1_done_valid  (stage1_done_valid),
      .stage1_done_beam   (stage1_done_beam),
      .readable_valid     (readable_valid),
      .readable_ready     (readable_ready),
      .readable_token     (readable_token),
      .readable_slot      (readable_slot),
      .readable_first     (readable_first),
      .bad_slots          (input_bad_slots),
      .write_started      (input_started),
      .write_block        (input_block),
      .write_slot         (input_slot),
      .writer_event_valid (source_valid[0]),
      .writer_event_ready (source_ready[0]),
      .writer_event_data  (source_event[0]),
      .tracker_event_valid(source_valid[1]),
      .tracker_event_ready(source_ready[1]),
      .tracker_event_data (source_event[1]),
      .timer_event_valid  (source_valid[2]),
      .timer_event_ready  (source_ready[2]),
      .timer_event_data   (source_event[2]),
      .fatal_request      (fatal_input),
      .quarantined        (input_quarantined)
  );

  // ---------------------------------------------------------------------------
  // Subband ring writer
  // ---------------------------------------------------------------------------
  pmt_mem_series_writer u_series_writer (
      .clk                (clk),
      .reset              (reset),
      .subband_ring_base  (cfg_memory.subband_ring_base[DRAM_ADDR_W-1:12]),
      .ring_blocks        (ring_blocks),
      .ring_ok            (ring_ok),
      .timeout_cycles     (timeout_cycles),
      .fatal              (fatal_error),
      .series_write       (series_write),
      .grant_active       (grant1_active),
      .grant_block        (grant1_block),
      .grant_slot         (series_slot),
      .burst_valid        (burst_valid[1]),
      .burst_grant        (burst_grant[1]),
      .burst_address      (burst_address[1]),
      .burst_len          (burst_len[1]),
      .w_valid            (writer_w_valid[1]),
      .w_ready            (writer_w_ready[1]),
      .w_data             (writer_w_data[1]),
      .w_last             (writer_w_last[1]),
      .b_valid            (writer_b_valid[1]),
      .b_ready            (writer_b_ready[1]),
      .b_resp             (m_axi_dram_bresp),
      .b_present          (m_axi_dram_bvalid && m_axi_dram_bid == AXI_ID_SERIES),
      .marker_valid       (marker_valid),
      .marker_ready       (marker_ready),
      .marker_token       (marker_token),
      .marker_slot        (marker_slot),
      .subband_valid      (subband_valid),
      .subband_ready      (subband_ready),
      .subband_token      (subband_token),
      .subband_slot       (subband_slot),
      .bad_set_valid      (bad_set_valid),
      .bad_set_beam       (bad_set_beam),
      .bad_set_slot       (bad_set_slot),
      .writer_event_valid (source_valid[3]),
      .writer_event_ready (source_ready[3]),
      .writer_event_data  (source_event[3]),
      .tracker_event_valid(source_valid[4]),
      .tracker_event_ready(source_ready[4]),
      .tracker_event_data (source_event[4]),
      .timer_event_valid  (source_valid[5]),
      .timer_event_ready  (source_ready[5]),
      .timer_event_data   (source_event[5]),
      .fatal_request      (fatal_series),
      .quarantined        (series_quarantined),
      .data_corrected     (queue_corrected[4]),
      .data_uncorrectable (queue_uncorrectable[4])
  );

  // ---------------------------------------------------------------------------
  // Tokens and grants
  // ---------------------------------------------------------------------------
  pmt_mem_token_ctrl u_token_ctrl (
      .clk               (clk),
      .reset             (reset),
      .ring_blocks       (ring_blocks),
      .subband_lead      (subband_lead),
      .readable_valid    (readable_valid),
      .readable_ready    (readable_ready),
      .readable_token    (readable_token),
      .readable_slot     (readable_slot),
      .readable_first    (readable_first),
      .subband_valid     (subband_valid),
      .subband_ready     (subband_ready),
      .subband_token     (subband_token),
      .subband_slot      (subband_slot),
      .sb1_token         (sb1_token),
      .sb1_done          (sb1_done),
      .sb2_token         (sb2_token),
      .sb2_done          (sb2_done),
      .stage1_done_valid (stage1_done_valid),
      .stage1_done_beam  (stage1_done_beam),
      .marker_valid      (marker_valid),
      .marker_ready      (marker_ready),
      .marker_token      (marker_token),
      .marker_slot       (marker_slot),
      .bad_set_valid     (bad_set_valid),
      .bad_set_beam      (bad_set_beam),
      .bad_set_slot      (bad_set_slot),
      .grant1_active     (grant1_active),
      .grant1_block      (grant1_block),
      .grant1_slot       (grant1_slot),
      .grant1_first_seq  (grant1_first_seq),
      .write_slot        (series_slot),
      .grant2_active     (grant2_active),
      .grant2_block      (grant2_block),
      .grant2_slot       (grant2_slot),
      .grant2_first_block(grant2_first_block),
      .bad_slots         (subband_bad_slots),
      .event1_valid      (source_valid[6]),
      .event1_ready      (source_ready[6]),
      .event1_data       (source_event[6]),
      .event2_valid      (source_valid[7]),
      .event2_ready      (source_ready[7]),
      .event2_data       (source_event[7])
  );

  // ---------------------------------------------------------------------------
  // Tile reads
  // ---------------------------------------------------------------------------
  logic                              tile_entry_valid;
  logic                              tile_entry_ready;
  response_kind_t                    tile_entry_kind;
  beam_t                             tile_entry_beam;
  block_t                            tile_entry_block;
  logic           [ DRAM_ADDR_W-1:0] tile_entry_address;
  logic           [INPUT_SLOT_W-1:0] tile_entry_slot;
  logic                              tile_ar_valid;
  logic                              tile_ar_take;
  logic           [ DRAM_ADDR_W-1:0] tile_ar_address;
  logic           [             7:0] tile_ar_len;
  logic                              tile_r_ready;
  logic                              tile_quarantined;
  logic           [             1:0] tile_queue_corrected;
  logic           [             1:0] tile_queue_uncorrectable;

  pmt_mem_tile_reader u_tile_reader (
      .clk            (clk),
      .reset          (reset),
      .input_ring_base(cfg_memory.input_ring_base[DRAM_ADDR_W-1:12]),
      .req_valid      (tile_read.req_valid),
      .req_ready      (tile_read.req_ready),
      .req_beam       (tile_read.req_beam),
      .req_seq        (tile_read.req_seq),
      .req_tile       (TILE_INDEX_W'(tile_read.req_tile)),
      .grant_active   (grant1_active),
      .grant_block    (grant1_block),
      .grant_slot     (grant1_slot),
      .grant_first_seq(grant1_first_seq),
      .bad_slots      (input_bad_slots),
      .entry_valid    (tile_entry_valid),
      .entry_ready    (tile_entry_ready),
      .entry_kind     (tile_entry_kind),
      .entry_beam     (tile_entry_beam),
      .entry_block    (tile_entry_block),
      .entry_address  (tile_entry_address),
      .entry_slot     (tile_entry_slot),
      .event_valid    (source_valid[8]),
      .event_ready    (source_ready[8]),
      .event_data     (source_event[8])
  );

  pmt_mem_read_port #(
      .ID          (AXI_ID_TILE),
      .ERROR_CODE  (MEM_TILE_READ_ERROR),
      .FLAGGED_BEAT(TILE_FLAGGED_BEAT),
      .INVALID_BEAT(TILE_FLAGGED_BEAT),
      // Tile responses carry no tag, so the queue keeps a single tag bit
      .TAG_W       (1)
  ) u_tile_port (
      .clk                (clk),
      .reset              (reset),
      .timeout_cycles     (timeout_cycles),
      .fatal              (fatal_error),
      .entry_valid        (tile_entry_valid),
      .entry_ready        (tile_entry_ready),
      .entry_kind         (tile_entry_kind),
      .entry_beats        (3'd4),
      .entry_last         (1'b1),
      .entry_tag          ('0),
      .entry_beam         (tile_entry_beam),
      .entry_block        (tile_entry_block),
      .entry_address      (tile_entry_address),
      .ar_valid           (tile_ar_valid),
      .ar_take            (tile_ar_take),
      .ar_address         (tile_ar_address),
      .ar_len             (tile_ar_len),
      .r_valid            (r_stage_valid && r_stage_id == AXI_ID_TILE),
      .r_ready            (tile_r_ready),
      .r_data             (r_stage_data),
      .r_resp             (r_stage_resp),
      .r_last             (r_stage_last),
      .r_present          (m_axi_dram_rvalid && m_axi_dram_rid == AXI_ID_TILE),
      .rsp_valid          (tile_read.rsp_valid),
      .rsp_last           (tile_read.rsp_last),
      .rsp_invalid        (tile_read.rsp_invalid),
      // Tile responses carry no tag
      .rsp_tag            (),
      .rsp_data           (tile_read.rsp_data),
      .event_valid        (source_valid[9]),
      .event_ready        (source_ready[9]),
      .event_data         (source_event[9]),
      .timer_event_valid  (source_valid[10]),
      .timer_event_ready  (source_ready[10]),
      .timer_event_data   (source_event[10]),
      .fatal_request      (fatal_tile),
      .quarantined        (tile_quarantined),
      .queue_corrected    (tile_queue_corrected),
      .queue_uncorrectable(tile_queue_uncorrectable)
  );

  // ---------------------------------------------------------------------------
  // Window reads
  // ---------------------------------------------------------------------------
  logic                             window_entry_valid;
  logic                             window_entry_ready;
  response_kind_t                   window_entry_kind;
  logic           [            2:0] window_entry_beats;
  logic                             window_entry_last;
  logic           [      TAG_W-1:0] window_entry_tag;
  beam_t                            window_entry_beam;
  block_t                           window_entry_block;
  logic           [DRAM_ADDR_W-1:0] window_entry_address;
  logic           [RING_SLOT_W-1:0] window_entry_slot;
  logic                             window_ar_valid;
  logic                             window_ar_take;
  logic           [DRAM_ADDR_W-1:0] window_ar_address;
  logic           [            7:0] window_ar_len;
  logic                             window_r_ready;
  logic                             window_quarantined;
  logic           [            1:0] window_queue_corrected;
  logic           [            1:0] window_queue_uncorrectable;

  pmt_mem_window_reader #(
      .TAG_W(TAG_W)
  ) u_window_reader (
      .clk              (clk),
      .reset            (reset),
      .subband_ring_base(cfg_memory.subband_ring_base[DRAM_ADDR_W-1:12]),
      .ring_blocks      (ring_blocks),
      .max_delay        (max_delay),
      .ring_ok          (ring_ok),
      .req_valid        (window_read.req_valid),
      .req_ready        (window_read.req_ready),
      .req_beam         (window_read.req_beam),
      .req_subband      (window_read.req_subband),
      .req_trial        (window_read.req_trial),
      .req_first_seq    (window_read.req_first_seq),
      .req_beats        (window_read.req_beats),
      .req_tag          (window_read.req_tag),
      .grant_active     (grant2_active),
      .grant_block      (grant2_block),
      .grant_slot       (grant2_slot),
      .grant_first_block(grant2_first_block),
      .bad_slots        (subband_bad_slots),
      .entry_valid      (window_entry_valid),
      .entry_ready      (window_entry_ready),
      .entry_kind       (window_entry_kind),
      .entry_beats      (window_entry_beats),
      .entry_last       (window_entry_last),
      .entry_tag        (window_entry_tag),
      .entry_beam       (window_entry_beam),
      .entry_block      (window_entry_block),
      .entry_address    (window_entry_address),
      .entry_slot       (window_entry_slot),
      .event_valid      (source_valid[11]),
      .event_ready      (source_ready[11]),
      .event_data       (source_event[11])
  );

  pmt_mem_read_port #(
      .ID          (AXI_ID_WINDOW),
      .ERROR_CODE  (MEM_WINDOW_READ_ERROR),
      .FLAGGED_BEAT(WINDOW_FLAGGED_BEAT),
      .INVALID_BEAT(WINDOW_INVALID_BEAT),
      .TAG_W       (TAG_W)
  ) u_window_port (
      .clk                (clk),
      .reset              (reset),
      .timeout_cycles     (timeout_cycles),
      .fatal              (fatal_error),
      .entry_valid        (window_entry_valid),
      .entry_ready        (window_entry_ready),
      .entry_kind         (window_entry_kind),
      .entry_beats        (window_entry_beats),
      .entry_last         (window_entry_last),
      .entry_tag          (window_entry_tag),
      .entry_beam         (window_entry_beam),
      .entry_block        (window_entry_block),
      .entry_address      (window_entry_address),
      .ar_valid           (window_ar_valid),
      .ar_take            (window_ar_take),
      .ar_address         (window_ar_address),
      .ar_len             (window_ar_len),
      .r_valid            (r_stage_valid && r_stage_id == AXI_ID_WINDOW),
      .r_ready            (window_r_ready),
      .r_data             (r_stage_data),
      .r_resp             (r_stage_resp),
      .r_last             (r_stage_last),
      .r_present          (m_axi_dram_rvalid && m_axi_dram_rid == AXI_ID_WINDOW),
      .rsp_valid          (window_read.rsp_valid),
      .rsp_last           (window_read.rsp_last),
      .rsp_invalid        (window_read.rsp_invalid),
      .rsp_tag            (window_read.rsp_tag),
      .rsp_data           (window_read.rsp_data),
      .event_valid        (source_valid[12]),
      .event_ready        (source_ready[12]),
      .event_data         (source_event[12]),
      .timer_event_valid  (source_valid[13]),
      .timer_event_ready  (source_ready[13]),
      .timer_event_data   (source_event[13]),
      .fatal_request      (fatal_window),
      .quarantined        (window_quarantined),
      .queue_corrected    (window_queue_corrected),
      .queue_uncorrectable(window_queue_uncorrectable)
  );

  // ---------------------------------------------------------------------------
  // Queue SECDED events
  // ---------------------------------------------------------------------------
  assign queue_corrected[0]     = tile_queue_corrected[0];
  assign queue_corrected[1]     = tile_queue_corrected[1];
  assign queue_corrected[2]     = window_queue_corrected[0];
  assign queue_corrected[3]     = window_queue_corrected[1];
  assign queue_uncorrectable[0] = tile_queue_uncorrectable[0];
  assign queue_uncorrectable[1] = tile_queue_uncorrectable[1];
  assign queue_uncorrectable[2] = window_queue_uncorrectable[0];
  assign queue_uncorrectable[3] = window_queue_uncorrectable[1];

  pmt_mem_queue_ecc #(
      .QUEUES(QUEUES)
  ) u_queue_ecc (
      .clk          (clk),
      .reset        (reset),
      .corrected    (queue_corrected),
      .uncorrectable(queue_uncorrectable),
      .event_valid  (source_valid[15]),
      .event_ready  (source_ready[15]),
      .event_data   (source_event[15])
  );

  // ---------------------------------------------------------------------------
  // AXI channels
  // ---------------------------------------------------------------------------
  pmt_mem_axi u_axi (
      .clk               (clk),
      .reset             (reset),
      .fatal             (fatal_error),
      .m_axi_dram_awid   (m_axi_dram_awid),
      .m_axi_dram_awaddr (m_axi_dram_awaddr),
      .m_axi_dram_awlen  (m_axi_dram_awlen),
      .m_axi_dram_awsize (m_axi_dram_awsize),
      .m_axi_dram_awburst(m_axi_dram_awburst),
      .m_axi_dram_awvalid(m_axi_dram_awvalid),
      .m_axi_dram_awready(m_axi_dram_awready),
      .m_axi_dram_wdata  (m_axi_dram_wdata),
      .m_axi_dram_wstrb  (m_axi_dram_wstrb),
      .m_axi_dram_wlast  (m_axi_dram_wlast),
      .m_axi_dram_wvalid (m_axi_dram_wvalid),
      .m_axi_dram_wready (m_axi_dram_wready),
      .m_axi_dram_bid    (m_axi_dram_bid),
      .m_axi_dram_bvalid (m_axi_dram_bvalid),
      .m_axi_dram_bready (m_axi_dram_bready),
      .m_axi_dram_arid   (m_axi_dram_arid),
      .m_axi_dram_araddr (m_axi_dram_araddr),
      .m_axi_dram_arlen  (m_axi_dram_arlen),
      .m_axi_dram_arsize (m_axi_dram_arsize),
      .m_axi_dram_arburst(m_axi_dram_arburst),
      .m_axi_dram_arvalid(m_axi_dram_arvalid),
      .m_axi_dram_arready(m_axi_dram_arready),
      .m_axi_dram_rid    (m_axi_dram_rid),
      .m_axi_dram_rdata  (m_axi_dram_rdata),
      .m_axi_dram_rresp  (m_axi_dram_rresp),
      .m_axi_dram_rlast  (m_axi_dram_rlast),
      .m_axi_dram_rvalid (m_axi_dram_rvalid),
      .m_axi_dram_rready (m_axi_dram_rready),
      .tile_ar_valid     (tile_ar_valid),
      .tile_ar_take      (tile_ar_take),
      .tile_ar_address   (tile_ar_address),
      .tile_ar_len       (tile_ar_len),
      .window_ar_valid   (window_ar_valid),
      .window_ar_take    (window_ar_take),
      .window_ar_address (window_ar_address),
      .window_ar_len     (window_ar_len),
      .r_stage_valid     (r_stage_valid),
      .r_stage_id        (r_stage_id),
      .r_stage_data      (r_stage_data),
      .r_stage_resp      (r_stage_resp),
      .r_stage_last      (r_stage_last),
      .tile_r_ready      (tile_r_ready),
      .window_r_ready    (window_r_ready),
      .burst_valid       (burst_valid),
      .burst_grant       (burst_grant),
      .burst_address     (burst_address),
      .burst_len         (burst_len),
      .writer_w_valid    (writer_w_valid),
      .writer_w_ready    (writer_w_ready),
      .writer_w_data     (writer_w_data),
      .writer_w_last     (writer_w_last),
      .writer_b_valid    (writer_b_valid),
      .writer_b_ready    (writer_b_ready),
      .config_pending    (config_error && !config_error_seen),
      .config_info       ({16'd0, cfg_memory.subband_ring_blocks, cfg_memory.max_delay_blocks}),
      .config_taken      (config_event_taken),
      .event_valid       (source_valid[14]),
      .event_ready       (source_ready[14]),
      .event_data        (source_event[14])
  );

  pmt_mem_events #(
      .SOURCES(SOURCES)
  ) u_events (
      .clk         (clk),
      .reset       (reset),
      .source_valid(source_valid),
      .source_ready(source_ready),
      .source_event(source_event),
      .count       (count),
      .log         (log)
  );

endmodule
