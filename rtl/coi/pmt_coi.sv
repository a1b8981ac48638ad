// =============================================================================
// pmt_coi.sv : cross-beam coincidence veto and trigger messages
// =============================================================================

module pmt_coi
  import pmt_pkg::*;
  import pmt_csr_map_pkg::*;
(
    input  logic                                  clk,
    input  logic                                  reset,
    // Ring fields of cfg_output belong to pmt_dma
    /* verilator lint_off UNUSEDSIGNAL */
    input  pmt_pkg::cfg_output_t                  cfg_output,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                  [NUM_BEAMS-1:0] beam_lost,
    input  logic                  [NUM_BEAMS-1:0] beam_ahead,
           pmt_record_if.sink                     record_in,
           pmt_offer_if.sink                      offer,
           pmt_record_if.source                   record_out,
    output logic                                  m_axis_trigger_tvalid,
    input  logic                                  m_axis_trigger_tready,
    output logic                  [         63:0] m_axis_trigger_tdata,
    output logic                                  m_axis_trigger_tlast,
           pmt_count_if.source                    count,
           pmt_log_if.source                      log,
           pmt_scrub_if.responder                 scrub
);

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
  localparam int PREFETCH_DEPTH = 4;
  localparam int PREFETCH_COUNT_W = $clog2(PREFETCH_DEPTH + 1);
  localparam int COUNT_QUEUE_DEPTH = 8;
  localparam int COUNT_QUEUE_W = $clog2(COUNT_QUEUE_DEPTH + 1);
  localparam int LOG_DEPTH = 4;

  localparam int MESSAGE_BEATS = 4;
  localparam int MESSAGE_W = MESSAGE_BEATS * TRIGGER_DATA_W;
  localparam int REACH_WINDOW = 16;
  localparam int MIN_TRIAL_SHIFT = (FINE_TRIAL_W > 6) ? FINE_TRIAL_W - 6 : 0;

  localparam logic [7:0] MESSAGE_FORMAT = 8'h01;

  localparam logic [7:0] LOG_MAP_READ = PMT_COI_LOG_MAP_READ[7:0];
  localparam logic [7:0] LOG_MAP_MARK = PMT_COI_LOG_MAP_MARK[7:0];
  localparam logic [7:0] LOG_RECORD_LOST = PMT_COI_LOG_RECORD_LOST[7:0];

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
    logic [31:0]                stamp;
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
  // Clear after reset
  // ---------------------------------------------------------------------------
  logic                     clearing;
  logic [MAP_ADDRESS_W-1:0] clear_address;
  logic                     accept;

  always_ff @(posedge clk) begin
    if (reset) begin
      clearing      <= 1'b1;
      clear_address <= '0;
    end else if (clearing) begin
      clear_address <= clear_address + 1'b1;
      if (clear_address == MAP_ADDRESS_W'(MAP_WORDS - 1)) begin
        clearing <= 1'b0;
      end
    end
  end

  assign accept            = !reset && !clearing;
  assign record_in.ready   = accept;
  assign offer.offer_ready = accept;

  // ---------------------------------------------------------------------------
  // Cell address
  // ---------------------------------------------------------------------------
  logic [3:0] trial_shift;

  assign trial_shift = (cfg_output.trial_shift < 4'(MIN_TRIAL_SHIFT)) ?
      4'(MIN_TRIAL_SHIFT) : cfg_output.trial_shift;

  // Time position is the sequence without its two low bits
  function automatic logic [MAP_ADDRESS_W-1:0] cell_address(
      input logic [SAMPLE_INDEX_W+1:2] position, input fine_trial_t trial);
    logic [1:0] slot;
    logic [2:0] time_bin;
    logic [5:0] trial_bin;
    slot      = position[SAMPLE_INDEX_W+1:SAMPLE_INDEX_W];
    time_bin  = position[SAMPLE_INDEX_W-1:2] >> cfg_output.time_shift;
    trial_bin = 6'(trial >> trial_shift);
    return {slot, time_bin, trial_bin};
  endfunction

  // ---------------------------------------------------------------------------
  // Event marks
  // ---------------------------------------------------------------------------
  logic                       mark_valid;
  logic   [MAP_ADDRESS_W-1:0] mark_address;
  beam_t                      mark_beam;
  block_t                     mark_block;

  always_ff @(posedge clk) begin
    if (reset) begin
      mark_valid <= 1'b0;
    end else begin
      mark_valid <= offer.mark_valid && accept;
    end
  end

  always_ff @(posedge clk) begin
    mark_address <= cell_address(offer.mark.seq[SAMPLE_INDEX_W+1:2], offer.mark.trial);
    mark_beam    <= offer.mark.beam;
    mark_block   <= offer.mark.seq[SEQ_W-1:SAMPLE_INDEX_W];
  end

  // ---------------------------------------------------------------------------
  // Record queue
  // ---------------------------------------------------------------------------
  logic                         record_take;
  logic                         hold_write;
  logic    [HOLD_ADDRESS_W-1:0] hold_write_address;
  logic    [HOLD_ADDRESS_W-1:0] hold_write_pointer;
  logic    [HOLD_ADDRESS_W-1:0] hold_read_pointer;
  logic    [  HOLD_COUNT_W-1:0] hold_count;
  logic                         hold_read;
  record_t                      hold_read_data;
  logic                         hold_read_corrected;
  logic                         hold_read_uncorrectable;
  logic                         hold_scrub_corrected;
  logic                         hold_scrub_uncorrectable;

  assign record_take = record_in.valid && accept;
  assign hold_write = record_take || (clearing && !reset && int'(clear_address) < HOLD_DEPTH);
  assign hold_write_address = clearing ? HOLD_ADDRESS_W'(clear_address) : hold_write_pointer;

  pmt_ecc_ram #(
      .DATA_W($bits(record_t)),
      .DEPTH (HOLD_DEPTH)
  ) u_hold_ram (
      .clk                (clk),
      .reset              (reset),
      .write_enable       (hold_write),
      .write_address      (hold_write_address),
      .write_data         (clearing ? record_t'('0) : record_in.record),
      .read_enable        (hold_read),
      .read_address       (hold_read_pointer),
      .read_data          (hold_read_data),
      .read_corrected     (hold_read_corrected),
      .read_uncorrectable (hold_read_uncorrectable),
      .scrub_tick         (scrub.tick),
      .scrub_corrected    (hold_scrub_corrected),
      .scrub_uncorrectable(hold_scrub_uncorrectable)
  );

  always_ff @(posedge clk) begin
    if (reset) begin
      hold_write_pointer <= '0;
      hold_read_pointer  <= '0;
      hold_count         <= '0;
    end else begin
      if (record_take) begin
        hold_write_pointer <= hold_write_pointer + 1'b1;
      end
      if (hold_read) begin
        hold_read_pointer <= hold_read_pointer + 1'b1;
      end
      hold_count <= hold_count + HOLD_COUNT_W'(record_take) - HOLD_COUNT_W'(hold_read);
    end
  end

  // ---------------------------------------------------------------------------
  // Beam-blocks
  // ---------------------------------------------------------------------------
  logic   [               31:0] now;
  logic   [GROUP_RECORDS_W-1:0] pending_records;
  logic                         done_take;
  group_t                       done_group;
  group_t                       head;
  logic                         head_valid;
  logic                         group_pop;
  logic                         group_room;
  logic   [  GROUP_COUNT_W-1:0] group_count;
  logic                         done_seen       [NUM_BEAMS];
  block_t                       last_done       [NUM_BEAMS];

  assign done_take = offer.block_done && accept;
  assign done_group = '{
          beam: offer.done_beam,
          block: offer.done_block,
          records: pending_records + GROUP_RECORDS_W'(record_take),
          stamp: now
      };

  always_ff @(posedge clk) begin
    if (reset) begin
      now             <= '0;
      pending_records <= '0;
      for (int b = 0; b < NUM_BEAMS; b++) begin
        done_seen[b] <= 1'b0;
        last_done[b] <= '0;
      end
    end else begin
      now <= now + 1'b1;
      if (done_take) begin
        pending_records            <= '0;
        done_seen[offer.done_beam] <= 1'b1;
        last_done[offer.done_beam] <= offer.done_block;
      end else if (record_take) begin
        pending_records <= pending_records + 1'b1;
      end
    end
  end

  pmt_sync_fifo #(
      .WIDTH($bits(group_t)),
      .DEPTH(GROUP_DEPTH)
  ) u_group_queue (
      .clk      (clk),
      .reset    (reset),
      .in_valid (done_take),
      .in_ready (group_room),
      .in_data  (done_group),
      .out_valid(head_valid),
      .out_ready(group_pop),
      .out_data (head),
      .count    (group_count)
  );

  // ---------------------------------------------------------------------------
  // Decision rules for the head beam-block
  // ---------------------------------------------------------------------------
  // The rules are registered, and a new head waits one cycle for them.
  logic                    decided_valid;
  block_t                  decided_block;
  logic    [NUM_BEAMS-1:0] beam_ready;
  logic                    rule_complete;
  logic                    rule_late;
  logic                    rule_deadline;
  logic                    rule_forced;
  logic                    head_settled;
  logic                    head_decided;
  reason_t                 head_reason;
  block_t                  late_distance;

  always_comb begin
    for (int b = 0; b < NUM_BEAMS; b++) begin
      block_t distance;
      distance = last_done[b] - head.block;
      beam_ready[b] = beam_lost[b] || beam_ahead[b] ||
          (done_seen[b] && distance < BLOCK_W'(REACH_WINDOW));
    end
  end

  assign late_distance = decided_block - head.block;

  always_ff @(posedge clk) begin
    if (reset) begin
      rule_complete <= 1'b0;
      rule_late     <= 1'b0;
      rule_deadline <= 1'b0;
      rule_forced   <= 1'b0;
      head_settled  <= 1'b0;
    end else begin
      rule_complete <= &beam_ready;
      rule_late <= decided_valid && late_distance < BLOCK_W'(REACH_WINDOW);
      rule_deadline <= now - head.stamp >= cfg_output.decide_deadline;
      rule_forced <= HOLD_COUNT_W'(HOLD_DEPTH) - hold_count < HOLD_COUNT_W'(HOLD_MARGIN) ||
          GROUP_COUNT_W'(GROUP_DEPTH) - group_count < GROUP_COUNT_W'(2);
      head_settled <= head_valid && !group_pop;
    end
  end

  assign head_decided = head_valid && head_settled &&
      (rule_complete || rule_late || rule_deadline || rule_forced);

  always_comb begin
    if (rule_complete) begin
      head_reason = REASON_COMPLETE;
    end else if (rule_late) begin
      head_reason = REASON_LATE;
    end else if (rule_deadline) begin
      head_reason = REASON_DEADLINE;
    end else begin
      head_reason = REASON_FORCED;
    end
  end

  // ---------------------------------------------------------------------------
  // Issue of decided beam-blocks and their records
  // ---------------------------------------------------------------------------
  logic                           issue_room;
  logic                           issue_valid;
  logic                           issue_is_group;
  reason_t                        issue_reason;
  beam_t                          issue_beam;
  block_t                         issue_block;
  logic    [ GROUP_RECORDS_W-1:0] records_left;
  beam_t                          group_beam;
  block_t                         group_block;
  logic                           prefetch_room;
  logic    [PREFETCH_COUNT_W-1:0] prefetch_count;

  assign issue_room = 32'(prefetch_count) + 32'(issue_valid) < PREFETCH_DEPTH;
  assign group_pop  = head_decided && records_left == '0 && issue_room;
  assign hold_read  = records_left != '0 && issue_room;

  always_ff @(posedge clk) begin
    if (reset) begin
      records_left  <= '0;
      issue_valid   <= 1'b0;
      decided_valid <= 1'b0;
      decided_block <= '0;
    end else begin
      issue_valid <= group_pop || hold_read;
      if (group_pop) begin
        records_left <= head.records;
        if (head_reason != REASON_LATE) begin
          decided_valid <= 1'b1;
          decided_block <= head.block;
        end
      end else if (hold_read) begin
        records_left <= records_left - 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (group_pop) begin
      group_beam  <= head.beam;
      group_block <= head.block;
    end
    issue_is_group <= group_pop;
    issue_reason   <= head_reason;
    issue_beam     <= group_pop ? head.beam : group_beam;
    issue_block    <= group_pop ? head.block : group_block;
  end

  // The record word arrives one cycle after its read
  item_t prefetch_in;
  item_t prefetch_head;
  logic  prefetch_valid;
  logic  prefetch_pop;

  always_comb begin
    prefetch_in.is_group = issue_is_group;
    prefetch_in.reason   = issue_reason;
    prefetch_in.lost     = !issue_is_group && hold_read_uncorrectable;
    prefetch_in.beam     = issue_beam;
    prefetch_in.block    = issue_block;
    prefetch_in.record   = hold_read_data;
  end

  pmt_sync_fifo #(
      .WIDTH($bits(item_t)),
      .DEPTH(PREFETCH_DEPTH)
  ) u_prefetch (
      .clk      (clk),
      .reset    (reset),
      .in_valid (issue_valid),
      .in_ready (prefetch_room),
      .in_data  (prefetch_in),
      .out_valid(prefetch_valid),
      .out_ready(prefetch_pop),
      .out_data (prefetch_head),
      .count    (prefetch_count)
  );

  // ---------------------------------------------------------------------------
  // Map lookup of the peak cell
  // ---------------------------------------------------------------------------
  logic                       count_gate;
  logic                       lookup_needed;
  logic                       lookup_grant;
  logic   [MAP_ADDRESS_W-1:0] lookup_address;
  logic                       map_result_valid;
  logic                       map_uncorrectable;
  logic                       map_damaged;
  logic                       map_used;
  block_t                     map_block;
  logic   [    NUM_BEAMS-1:0] map_beams;
  logic                       mark_damaged;
  logic   [MAP_ADDRESS_W-1:0] damaged_address;
  beam_t                      damaged_beam;
  logic   [             15:0] damaged_block;
  logic                       map_corrected;
  logic                       map_uncorrectable_report;
  logic   [COUNT_QUEUE_W-1:0] count_queue_count;

  assign lookup_address = cell_address(
      prefetch_head.record.peak_seq[SAMPLE_INDEX_W+1:2],
      fine_trial_t'(prefetch_head.record.peak_trial)
  );
  assign count_gate = 32'(count_queue_count) <= COUNT_QUEUE_DEPTH - 6;
  assign lookup_needed = !prefetch_head.is_group && !prefetch_head.lost;
  assign prefetch_pop = prefetch_valid && count_gate && (!lookup_needed || lookup_grant);

  pmt_coi_map #(
      .MAP_WORDS(MAP_WORDS)
  ) u_map (
      .clk                 (clk),
      .reset               (reset),
      .clear_valid         (clearing && !reset),
      .clear_address       (clear_address),
      .mark_valid          (mark_valid),
      .mark_address        (mark_address),
      .mark_beam           (mark_beam),
      .mark_block          (mark_block),
      .mark_damaged        (mark_damaged),
      .damaged_address     (damaged_address),
      .damaged_beam        (damaged_beam),
      .damaged_block       (damaged_block),
      .lookup_valid        (prefetch_valid && count_gate && lookup_needed),
      .lookup_address      (lookup_address),
      .lookup_grant        (lookup_grant),
      .result_valid        (map_result_valid),
      .result_uncorrectable(map_uncorrectable),
      .result_used         (map_used),
      .result_damaged      (map_damaged),
      .result_block        (map_block),
      .result_beams        (map_beams),
      .scrub_tick          (scrub.tick),
      .ecc_corrected       (map_corrected),
      .ecc_uncorrectable   (map_uncorrectable_report)
  );

  // Items travel beside the map pipeline for three cycles
  logic                      stage_valid  [1:3];
  item_t                     stage_item   [1:3];
  logic  [MAP_ADDRESS_W-1:0] stage_address[1:3];

  always_ff @(posedge clk) begin
    if (reset) begin
      for (int s = 1; s <= 3; s++) begin
        stage_valid[s] <= 1'b0;
      end
    end else begin
      stage_valid[1] <= prefetch_pop;
      stage_valid[2] <= stage_valid[1];
      stage_valid[3] <= stage_valid[2];
    end
  end

  always_ff @(posedge clk) begin
    stage_item[1] <= prefetch_head;
    stage_item[2] <= stage_item[1];
    stage_item[3] <= stage_item[2];
    stage_address[1] <= lookup_address;
    stage_address[2] <= stage_address[1];
    stage_address[3] <= stage_address[2];
  end

  // ---------------------------------------------------------------------------
  // Peak cell count
  // ---------------------------------------------------------------------------
  block_t                     peak_block;
  block_t                     stale_distance;
  logic                       cell_match;
  logic                       cell_error;
  logic                       cell_stale;
  logic   [             15:0] cell_count;
  logic                       judge_valid;
  item_t                      judge_item;
  logic                       judge_error;
  logic                       judge_stale;
  logic   [             15:0] judge_count;
  logic   [MAP_ADDRESS_W-1:0] judge_address;

  assign peak_block = stage_item[3].record.peak_seq[SEQ_W-1:SAMPLE_INDEX_W];
  assign stale_distance = map_block - peak_block;
  assign cell_match = map_used && map_block == peak_block;
  assign cell_error = map_uncorrectable || (cell_match && map_damaged);
  assign cell_stale = !cell_error && map_used && stale_distance != '0 && !stale_distance[BLOCK_W-1];
  assign cell_count = cell_match ? 16'($countones(map_beams)) : 16'd0;

  always_ff @(posedge clk) begin
    if (reset) begin
      judge_valid <= 1'b0;
    end else begin
      judge_valid <= stage_valid[3];
    end
  end

  always_ff @(posedge clk) begin
    judge_item    <= stage_item[3];
    judge_error   <= cell_error;
    judge_stale   <= cell_stale;
    judge_count   <= (cell_error || cell_stale) ? 16'd0 : cell_count;
    judge_address <= stage_address[3];
  end

  // ---------------------------------------------------------------------------
  // Veto, holdoff and trigger
  // ---------------------------------------------------------------------------
  logic                    judge_record;
  logic                    unknown;
  logic                    vetoed;
  logic                    candidate;
  logic                    continuation;
  logic                    held_off;
  logic                    want_message;
  logic                    message_push;
  logic                    message_room;
  logic                    message_dropped;
  logic    [         15:0] message_sequence;
  logic                    holdoff_valid     [NUM_BEAMS];
  seq_t                    holdoff_peak      [NUM_BEAMS];
  seq_t                    holdoff_distance;
  record_t                 record_final;
  logic    [MESSAGE_W-1:0] message;
  beam_t                   judge_beam;
  logic                    trigger_sent;
  beam_t                   trigger_sent_beam;

  assign judge_record = judge_valid && !judge_item.is_group && !judge_item.lost;
  assign judge_beam = judge_item.beam;
  assign unknown = judge_error || judge_stale;
  assign vetoed = !unknown && judge_count > 16'(cfg_output.veto_beams);
  assign candidate = judge_item.record.flags[RECORD_FLAG_TRIGGERED];
  assign holdoff_distance = judge_item.record.peak_seq - holdoff_peak[judge_beam];
  assign continuation = judge_item.record.flags[RECORD_FLAG_CONTINUATION];
  assign held_off = continuation ||
      (holdoff_valid[judge_beam] && holdoff_distance < 32'(cfg_output.trigger_holdoff));
  assign want_message = judge_record && candidate && !vetoed && !unknown && !held_off;
  assign message_push = want_message && message_room;
  assign message_dropped = want_message && !message_room;

  always_comb begin
    record_final                                  = judge_item.record;
    record_final.coincidence_count                = judge_count;
    record_final.flags[RECORD_FLAG_VETOED]        = vetoed;
    record_final.flags[RECORD_FLAG_TRIGGERED]     = message_push;
    record_final.flags[RECORD_FLAG_COUNT_UNKNOWN] = unknown;
  end

  always_comb begin
    message[0*TRIGGER_DATA_W+:TRIGGER_DATA_W] = {
      record_final.peak_seq, MESSAGE_FORMAT, record_final.beam, message_sequence
    };
    message[1*TRIGGER_DATA_W+:TRIGGER_DATA_W] = {
      record_final.coincidence_count,
      record_final.flags,
      record_final.width_index,
      record_final.snr,
      record_final.peak_trial
    };
    message[2*TRIGGER_DATA_W+:TRIGGER_DATA_W] = {record_final.end_seq, record_final.start_seq};
    message[3*TRIGGER_DATA_W+:TRIGGER_DATA_W] = {
      record_final.record_sequence,
      record_final.peak_trial << 1,
      record_final.start_seq - {15'd0, record_final.trial_last, 1'b0}
    };
  end

  always_ff @(posedge clk) begin
    if (reset) begin
      message_sequence <= '0;
      for (int b = 0; b < NUM_BEAMS; b++) begin
        holdoff_valid[b] <= 1'b0;
        holdoff_peak[b]  <= '0;
      end
    end else begin
      if (want_message) begin
        message_sequence <= message_sequence + 1'b1;
      end
      if (message_push) begin
        holdoff_valid[judge_beam] <= 1'b1;
        holdoff_peak[judge_beam]  <= judge_item.record.peak_seq;
      end
    end
  end

  pmt_coi_trigger #(
      .QUEUE_MESSAGES(4),
      .MESSAGE_BEATS (MESSAGE_BEATS)
  ) u_trigger (
      .clk                  (clk),
      .reset                (reset),
      .push                 (message_push),
      .message              (message),
      .message_beam         (judge_beam),
      .room                 (message_room),
      .m_axis_trigger_tvalid(m_axis_trigger_tvalid),
      .m_axis_trigger_tready(m_axis_trigger_tready),
      .m_axis_trigger_tdata (m_axis_trigger_tdata),
      .m_axis_trigger_tlast (m_axis_trigger_tlast),
      .sent                 (trigger_sent),
      .sent_beam            (trigger_sent_beam)
  );

  // ---------------------------------------------------------------------------
  // Records towards the host ring
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (reset) begin
      record_out.valid <= 1'b0;
    end else begin
      record_out.valid <= judge_record;
    end
  end

  always_ff @(posedge clk) begin
    record_out.record <= record_final;
  end

  // ---------------------------------------------------------------------------
  // Counters, trigger sends first
  // ---------------------------------------------------------------------------
  logic         count_push;
  count_event_t count_entry;
  count_event_t count_head;
  logic         count_head_valid;
  logic         count_pop;

  always_comb begin
    count_push          = 1'b0;
    count_entry.beam    = judge_beam;
    count_entry.counter = COUNT_RECORDS_VETOED;
    if (judge_valid && judge_item.is_group) begin
      count_push = judge_item.reason != REASON_COMPLETE;
      case (judge_item.reason)
        REASON_LATE:     count_entry.counter = COUNT_BLOCKS_LATE;
        REASON_DEADLINE: count_entry.counter = COUNT_BLOCKS_DEADLINE;
        default:         count_entry.counter = COUNT_BLOCKS_FORCED;
      endcase
    end else if (judge_valid && judge_item.lost) begin
      count_push          = 1'b1;
      count_entry.counter = COUNT_RECORDS_LOST;
    end else if (judge_record) begin
      count_push = judge_error || judge_stale || vetoed || (candidate && held_off) ||
          message_dropped;
      if (judge_error) begin
        count_entry.counter = COUNT_MAP_ERRORS;
      end else if (judge_stale) begin
        count_entry.counter = COUNT_MAP_STALE;
      end else if (vetoed) begin
        count_entry.counter = COUNT_RECORDS_VETOED;
      end else if (candidate && held_off) begin
        count_entry.counter = COUNT_TRIGGERS_HELD_OFF;
      end else begin
        count_entry.counter = COUNT_TRIGGERS_DROPPED;
      end
    end
  end

  pmt_sync_fifo #(
      .WIDTH($bits(count_event_t)),
      .DEPTH(COUNT_QUEUE_DEPTH)
  ) u_count_queue (
      .clk      (clk),
      .reset    (reset),
      .in_valid (count_push),
      .in_ready (),
      .in_data  (count_entry),
      .out_valid(count_head_valid),
      .out_ready(count_pop),
      .out_data (count_head),
      .count    (count_queue_count)
  );

  assign count_pop = count_head_valid && !trigger_sent;

  always_ff @(posedge clk) begin
    if (reset) begin
      count.valid <= 1'b0;
    end else begin
      count.valid <= trigger_sent || count_head_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (trigger_sent) begin
      count.counter <= COUNT_TRIGGERS_SENT;
      count.beam    <= trigger_sent_beam;
    end else begin
      count.counter <= count_head.counter;
      count.beam    <= count_head.beam;
    end
  end

  // ---------------------------------------------------------------------------
  // Error log
  // ---------------------------------------------------------------------------
  // A mark's entry goes first because marks never wait, and a decision's
  // entry waits in a one-entry register for a free cycle.
  logic       decision_log;
  log_event_t decision_entry;
  logic       waiting_log;
  log_event_t waiting_entry;
  logic       log_push;
  log_event_t log_entry;



  always_comb begin
    decision_log = 1'b0;
    decision_entry = '{
        unit: UNIT_COI,
        code: LOG_MAP_READ,
        beam: 8'(judge_beam),
        info: {5'd0, judge_address, judge_item.record.peak_seq[SAMPLE_INDEX_W+:16]}
    };
    if (judge_valid && judge_item.lost) begin
      decision_log        = 1'b1;
      decision_entry.code = LOG_RECORD_LOST;
      decision_entry.info = {16'd0, judge_item.block[15:0]};
    end else if (judge_record && judge_error) begin
      decision_log = 1'b1;
    end
  end

  always_comb begin
    if (mark_damaged) begin
      log_push = 1'b1;
      log_entry = '{
          unit: UNIT_COI,
          code: LOG_MAP_MARK,
          beam: 8'(damaged_beam),
          info: {5'd0, damaged_address, damaged_block}
      };
    end else begin
      log_push  = waiting_log;
      log_entry = waiting_entry;
    end
  end

  always_ff @(posedge clk) begin
    if (reset) begin
      waiting_log <= 1'b0;
    end else if (decision_log && (!waiting_log || !mark_damaged)) begin
      waiting_log <= 1'b1;
    end else if (!mark_damaged) begin
      waiting_log <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (decision_log && (!waiting_log || !mark_damaged)) begin
      waiting_entry <= decision_entry;
    end
  end

  pmt_sync_fifo #(
      .WIDTH($bits(log_event_t)),
      .DEPTH(LOG_DEPTH)
  ) u_log_queue (
      .clk      (clk),
      .reset    (reset),
      .in_valid (log_push),
      .in_ready (),
      .in_data  (log_entry),
      .out_valid(log.valid),
      .out_ready(log.ready),
      .out_data (log.event_entry),
      .count    ()
  );

  // ---------------------------------------------------------------------------
  // ECC reports
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (reset) begin
      scrub.corrected     <= 1'b0;
      scrub.uncorrectable <= 1'b0;
    end else begin
      scrub.corrected <= map_corrected || hold_read_corrected || hold_scrub_corrected;
      scrub.uncorrectable <= map_uncorrectable_report || hold_read_uncorrectable ||
          hold_scrub_uncorrectable;
    end
  end

endmodule
