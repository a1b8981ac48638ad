// =============================================================================
// pmt_coi_judge.sv : peak cell count, veto, holdoff and trigger message
// =============================================================================

module pmt_coi_judge
  import pmt_pkg::*;
  import pmt_coi_pkg::*;
(
    input  logic                             clk,
    input  logic                             reset,
    input  logic                             clear_valid,
    input  map_address_t                     clear_address,
    input  logic         [              7:0] veto_beams,
    input  logic         [             15:0] trigger_holdoff,
    // Decided items
    input  logic                             item_valid,
    input  item_t                            item,
    input  logic                             item_lookup,
    input  map_address_t                     item_address,
    output logic                             item_pop,
    // Credit for a record towards the host ring
    input  logic                             credit_open,
    output logic                             record_sent,
    // Map lookup of the peak cell
    output logic                             lookup_valid,
    output map_address_t                     lookup_address,
    input  logic                             lookup_grant,
    input  logic                             map_result_valid,
    input  logic                             map_uncorrectable,
    input  logic                             map_used,
    input  logic                             map_damaged,
    input  block_t                           map_block,
    input  logic         [    NUM_BEAMS-1:0] map_beams,
    // Records towards the host ring
    output logic                             out_valid,
    output record_t                          out_record,
    // Trigger messages
    output logic                             message_push,
    output logic         [    MESSAGE_W-1:0] message,
    output beam_t                            message_beam,
    input  logic                             message_room,
    // Counter events and the decision's log entry
    input  logic         [COUNT_QUEUE_W-1:0] count_queue_count,
    output logic                             count_push,
    output count_event_t                     count_entry,
    input  logic         [CHAIN_QUEUE_W-1:0] chain_queue_count,
    output logic                             chain_count_push,
    output count_event_t                     chain_count_entry,
    output logic                             decision_log,
    output log_event_t                       decision_entry,
    output logic                             decision_dropped,
    // Chain table ECC reports and scrubbing
    input  logic                             scrub_tick,
    output logic                             chain_corrected,
    output logic                             chain_uncorrectable
);

  // ---------------------------------------------------------------------------
  // Lookup issue
  // ---------------------------------------------------------------------------
  // An item is taken only while each counter queue has room for one event
  // from it and from each of the five items already past this point. An item
  // that becomes a record asks for the map only with a credit for it.
  logic count_gate;

  assign count_gate = 32'(count_queue_count) <= COUNT_QUEUE_DEPTH - 7 &&
      32'(chain_queue_count) <= CHAIN_QUEUE_DEPTH - 7;
  assign lookup_valid = item_valid && count_gate && item_lookup && credit_open;
  assign lookup_address = item_address;
  assign item_pop = item_valid && count_gate && (!item_lookup || lookup_grant);
  assign record_sent = item_pop && item_lookup;

  // Items travel beside the map pipeline for three cycles
  logic                         stage_valid  [1:3];
  item_t                        stage_item   [1:3];
  map_address_t                 stage_address[1:3];
  logic         [NUM_BEAMS-1:0] stage_select;

  always_ff @(posedge clk) begin
    if (reset) begin
      for (int s = 1; s <= 3; s++) begin
        stage_valid[s] <= 1'b0;
      end
    end else begin
      stage_valid[1] <= item_pop;
      stage_valid[2] <= stage_valid[1];
      stage_valid[3] <= stage_valid[2];
    end
  end

  always_ff @(posedge clk) begin
    stage_address[1] <= item_address;
    stage_address[2] <= stage_address[1];
    stage_address[3] <= stage_address[2];
    stage_item[1] <= item;
    stage_item[2] <= stage_item[1];
    stage_item[3] <= stage_item[2];
    stage_select <= NUM_BEAMS'(1) << stage_item[2].beam;
  end

  // ---------------------------------------------------------------------------
  // Peak cell count
  // ---------------------------------------------------------------------------
  block_t              peak_block;
  block_t              stale_distance;
  logic                cell_match;
  logic                cell_error;
  logic                cell_stale;
  logic         [15:0] cell_count;
  logic                judge_valid;
  item_t               judge_item;
  logic                judge_error;
  logic                judge_stale;
  logic                judge_vetoed;
  logic         [15:0] judge_count;
  map_address_t        judge_address;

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
    judge_item <= stage_item[3];
    judge_address <= stage_address[3];
    judge_error <= cell_error;
    judge_stale <= cell_stale;
    judge_count <= (cell_error || cell_stale) ? 16'd0 : cell_count;
    judge_vetoed <= !cell_error && !cell_stale && cell_count > 16'(veto_beams);
  end

  // ---------------------------------------------------------------------------
  // Holdoff look-ahead
  // ---------------------------------------------------------------------------
  // The holdoff of a record is worked out one stage early from the beam's
  // table entry and from the record ahead of it. The record ahead updates the
  // table only at the end of that cycle, so its peak is used instead when it
  // queued a message for the same beam.
  logic  judge_record;
  beam_t judge_beam;
  logic  holdoff_valid       [NUM_BEAMS];
  seq_t  holdoff_peak        [NUM_BEAMS];
  logic  table_valid;
  seq_t  table_peak;
  seq_t  stage_peak;
  seq_t  table_distance;
  seq_t  previous_distance;
  logic  judge_table_held;
  logic  judge_previous_held;
  logic  judge_same_beam;
  logic  previous_push;

  assign judge_record = judge_valid && !judge_item.is_group && !judge_item.lost;
  assign judge_beam   = judge_item.beam;
  assign stage_peak   = stage_item[3].record.peak_seq;

  always_comb begin
    table_valid = 1'b0;
    table_peak  = '0;
    for (int b = 0; b < NUM_BEAMS; b++) begin
      table_valid = table_valid | (stage_select[b] & holdoff_valid[b]);
      table_peak  = table_peak | (holdoff_peak[b] & {SEQ_W{stage_select[b]}});
    end
  end

  assign table_distance    = stage_peak - table_peak;
  assign previous_distance = stage_peak - judge_item.record.peak_seq;

  always_ff @(posedge clk) begin
    judge_table_held    <= table_valid && table_distance < 32'(trigger_holdoff);
    judge_previous_held <= previous_distance < 32'(trigger_holdoff);
    judge_same_beam     <= judge_record && judge_beam == stage_item[3].beam;
  end

  always_ff @(posedge clk) begin
    if (reset) begin
      previous_push <= 1'b0;
    end else begin
      previous_push <= message_push;
    end
  end

  // ---------------------------------------------------------------------------
  // Chain table
  // ---------------------------------------------------------------------------
  // The record queue keeps a record's chain number in its coincidence_count
  // field, which clustering leaves at zero
  function automatic chain_t chain_of(input logic is_continuation, input logic [15:0] stored_chain,
                                      input logic [15:0] record_sequence);
    return is_continuation ? chain_t'(stored_chain) : chain_t'(record_sequence);
  endfunction

  logic [CHAIN_INDEX_W-1:0] read_index;
  chain_t compare_chain;
  chain_t judge_chain;
  logic chain_write;
  logic chain_settled;
  logic entry_error;
  logic entry_available;
  logic entry_suppresses;
  snr_t entry_snr;
  snr_t chain_snr;
  logic chain_read_corrected;
  logic chain_read_uncorrectable;
  logic chain_scrub_corrected;
  logic chain_scrub_uncorrectable;

  assign read_index = CHAIN_INDEX_W'(chain_of(
      stage_item[1].record.flags[RECORD_FLAG_CONTINUATION],
      stage_item[1].record.coincidence_count,
      stage_item[1].record.record_sequence
  ));
  assign compare_chain = chain_of(
      stage_item[3].record.flags[RECORD_FLAG_CONTINUATION],
      stage_item[3].record.coincidence_count,
      stage_item[3].record.record_sequence
  );
  assign judge_chain = chain_of(
      judge_item.record.flags[RECORD_FLAG_CONTINUATION],
      judge_item.record.coincidence_count,
      judge_item.record.record_sequence
  );

  pmt_coi_chain u_chain (
      .clk(clk),
      .reset(reset),
      .clear_valid(clear_valid),
      .clear_address(clear_address),
      .read_valid         (stage_valid[1] && !stage_item[1].is_group && !stage_item[1].lost &&
                           stage_item[1].record.flags[RECORD_FLAG_CONTINUATION]),
      .read_beam(stage_item[1].beam),
      .read_index(read_index),
      .compare_beam(stage_item[3].beam),
      .compare_chain(compare_chain),
      .compare_peak(stage_item[3].record.peak_seq),
      .compare_snr($signed(stage_item[3].record.snr)),
      .write_valid(chain_write),
      .write_beam(judge_item.beam),
      .write_chain(judge_chain),
      .write_settled(chain_settled),
      .write_snr(chain_snr),
      .write_end(judge_item.record.end_seq),
      .entry_error(entry_error),
      .entry_available(entry_available),
      .entry_suppresses(entry_suppresses),
      .entry_snr(entry_snr),
      .scrub_tick(scrub_tick),
      .read_corrected(chain_read_corrected),
      .read_uncorrectable(chain_read_uncorrectable),
      .scrub_corrected(chain_scrub_corrected),
      .scrub_uncorrectable(chain_scrub_uncorrectable)
  );

  // ---------------------------------------------------------------------------
  // Veto, chain, holdoff and trigger
  // ---------------------------------------------------------------------------
  logic           unknown;
  logic           candidate;
  logic           continuation;
  logic           chain_error;
  logic           chain_missing;
  logic           suppressed;
  logic           on_own;
  logic           held_off;
  logic           want_message;
  logic           message_dropped;
  logic    [15:0] message_sequence;
  record_t        record_final;

  assign unknown = judge_error || judge_stale;
  assign candidate = judge_item.record.flags[RECORD_FLAG_TRIGGERED];
  assign continuation = judge_item.record.flags[RECORD_FLAG_CONTINUATION];
  assign chain_error = continuation && entry_error;
  assign chain_missing = continuation && !entry_error && !entry_available;
  assign suppressed = continuation && !entry_error && entry_available && entry_suppresses;
  assign on_own = !chain_error && !suppressed;
  assign held_off = (judge_same_beam && previous_push) ? judge_previous_held : judge_table_held;
  assign want_message = judge_record && candidate && !judge_vetoed && !unknown && on_own &&
      !held_off;
  assign message_push = want_message && message_room;
  assign message_dropped = want_message && !message_room;
  assign message_beam = judge_beam;

  // A suppressed continuation keeps the outcome and peak of its chain's
  // entry and moves its end, so the span follows the tail
  assign chain_write = judge_record;
  assign chain_settled = suppressed || judge_vetoed || unknown || chain_error ||
      (candidate && held_off) || message_push;
  assign chain_snr = suppressed ? entry_snr : $signed(judge_item.record.snr);

  always_comb begin
    record_final                                  = judge_item.record;
    record_final.coincidence_count                = judge_count;
    record_final.flags[RECORD_FLAG_VETOED]        = judge_vetoed;
    record_final.flags[RECORD_FLAG_TRIGGERED]     = message_push;
    record_final.flags[RECORD_FLAG_COUNT_UNKNOWN] = unknown;
  end

  // A queued message always carries TRIGGERED, so the flags are built
  // without the push decision
  always_comb begin
    logic [7:0] flags;
    flags = record_final.flags;
    flags[RECORD_FLAG_TRIGGERED] = 1'b1;
    message[0*TRIGGER_DATA_W+:TRIGGER_DATA_W] = {
      record_final.peak_seq, MESSAGE_FORMAT, record_final.beam, message_sequence
    };
    message[1*TRIGGER_DATA_W+:TRIGGER_DATA_W] = {
      record_final.coincidence_count,
      flags,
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

  // ---------------------------------------------------------------------------
  // Records towards the host ring
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (reset) begin
      out_valid <= 1'b0;
    end else begin
      out_valid <= judge_record;
    end
  end

  always_ff @(posedge clk) begin
    out_record <= record_final;
  end

  // ---------------------------------------------------------------------------
  // Counter events
  // ---------------------------------------------------------------------------
  logic         judge_count_push;
  count_event_t judge_count_entry;
  logic         held_off_counted;

  // A suppressed candidate counts in triggers_held_off through the chain
  // event queue, also when it is vetoed or has COUNT_UNKNOWN
  assign held_off_counted = candidate && !judge_vetoed && !unknown && on_own && held_off;

  always_comb begin
    judge_count_push          = 1'b0;
    judge_count_entry.beam    = judge_beam;
    judge_count_entry.counter = COUNT_RECORDS_VETOED;
    if (judge_valid && judge_item.is_group) begin
      judge_count_push = judge_item.reason != REASON_COMPLETE;
      case (judge_item.reason)
        REASON_LATE:     judge_count_entry.counter = COUNT_BLOCKS_LATE;
        REASON_DEADLINE: judge_count_entry.counter = COUNT_BLOCKS_DEADLINE;
        default:         judge_count_entry.counter = COUNT_BLOCKS_FORCED;
      endcase
    end else if (judge_valid && judge_item.lost) begin
      judge_count_push          = 1'b1;
      judge_count_entry.counter = COUNT_RECORDS_LOST;
    end else if (judge_record) begin
      judge_count_push = unknown || judge_vetoed || held_off_counted || message_dropped;
      if (judge_error) begin
        judge_count_entry.counter = COUNT_MAP_ERRORS;
      end else if (judge_stale) begin
        judge_count_entry.counter = COUNT_MAP_STALE;
      end else if (judge_vetoed) begin
        judge_count_entry.counter = COUNT_RECORDS_VETOED;
      end else if (held_off_counted) begin
        judge_count_entry.counter = COUNT_TRIGGERS_HELD_OFF;
      end else begin
        judge_count_entry.counter = COUNT_TRIGGERS_DROPPED;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (reset) begin
      count_push       <= 1'b0;
      chain_count_push <= 1'b0;
    end else begin
      count_push <= judge_count_push;
      chain_count_push <= judge_record && (chain_error || chain_missing || (suppressed && candidate));
    end
  end

  logic [COUNTER_ID_W-1:0] chain_counter;

  always_comb begin
    if (chain_error) begin
      chain_counter = COUNT_CHAIN_ERRORS;
    end else if (chain_missing) begin
      chain_counter = COUNT_CHAINS_MISSING;
    end else begin
      chain_counter = COUNT_TRIGGERS_HELD_OFF;
    end
  end

  always_ff @(posedge clk) begin
    count_entry <= judge_count_entry;
    chain_count_entry <= '{counter: chain_counter, beam: judge_beam};
  end

  // ---------------------------------------------------------------------------
  // Log entry of the decision
  // ---------------------------------------------------------------------------
  // A record with a map error and a chain error offers only its map_read
  // entry, and the chain_read entry is reported as dropped
  always_comb begin
    decision_log = 1'b0;
    decision_dropped = 1'b0;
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
      decision_log     = 1'b1;
      decision_dropped = chain_error;
    end else if (judge_record && chain_error) begin
      decision_log = 1'b1;
      decision_entry.code = LOG_CHAIN_READ;
      decision_entry.info = {judge_chain, judge_item.record.peak_seq[SAMPLE_INDEX_W+:16]};
    end
  end

  // ---------------------------------------------------------------------------
  // ECC reports of the chain table
  // ---------------------------------------------------------------------------
  assign chain_corrected     = chain_read_corrected || chain_scrub_corrected;
  assign chain_uncorrectable = chain_read_uncorrectable || chain_scrub_uncorrectable;

endmodule
