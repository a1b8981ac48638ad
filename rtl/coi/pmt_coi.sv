// =============================================================================
// pmt_coi.sv : cross-beam coincidence veto and trigger messages
// =============================================================================

module pmt_coi
  import pmt_pkg::*;
  import pmt_coi_pkg::*;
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
    output logic                  [          1:0] log_dropped,
           pmt_scrub_if.responder                 scrub
);

  // ---------------------------------------------------------------------------
  // Clear after reset
  // ---------------------------------------------------------------------------
  logic         clearing;
  map_address_t clear_address;
  logic         accept;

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

  // ---------------------------------------------------------------------------
  // Input registers
  // ---------------------------------------------------------------------------
  // Records, marks and beam-block ends are registered as they arrive, so no
  // path runs from pmt_cnd into the coincidence logic. accept is a flop that
  // is low from the second cycle of reset until the clear has ended, so that
  // ready depends on no input through logic.
  logic        record_held_valid;
  record_t     record_held;
  chain_t      chain_held;
  logic        mark_held_valid;
  event_mark_t mark_held;
  logic        done_held;
  beam_t       done_beam_held;
  block_t      done_block_held;

  always_ff @(posedge clk) begin
    accept <= !reset && !(clearing && clear_address != MAP_ADDRESS_W'(MAP_WORDS - 1));
  end

  assign record_in.ready   = accept;
  assign offer.offer_ready = accept;

  always_ff @(posedge clk) begin
    if (reset) begin
      record_held_valid <= 1'b0;
      mark_held_valid   <= 1'b0;
      done_held         <= 1'b0;
    end else begin
      record_held_valid <= record_in.valid && accept;
      mark_held_valid   <= offer.mark_valid && accept;
      done_held         <= offer.block_done && accept;
    end
  end

  always_ff @(posedge clk) begin
    record_held     <= record_in.record;
    chain_held      <= record_in.chain;
    mark_held       <= offer.mark;
    done_beam_held  <= offer.done_beam;
    done_block_held <= offer.done_block;
  end

  // ---------------------------------------------------------------------------
  // Event marks
  // ---------------------------------------------------------------------------
  logic         mark_valid;
  map_address_t mark_address;
  beam_t        mark_beam;
  block_t       mark_block;

  always_ff @(posedge clk) begin
    if (reset) begin
      mark_valid <= 1'b0;
    end else begin
      mark_valid <= mark_held_valid;
    end
  end

  always_ff @(posedge clk) begin
    mark_address <= cell_address(
        mark_held.seq[SAMPLE_INDEX_W+1:2],
        mark_held.trial,
        cfg_output.time_shift,
        cfg_output.trial_shift
    );
    mark_beam <= mark_held.beam;
    mark_block <= mark_held.seq[SEQ_W-1:SAMPLE_INDEX_W];
  end

  // ---------------------------------------------------------------------------
  // Record queue and decision
  // ---------------------------------------------------------------------------
  logic record_take;
  logic done_take;
  logic item_valid;
  item_t item;
  logic item_lookup;
  map_address_t item_address;
  logic item_pop;
  logic queue_short;
  logic [2:0] decide_corrected;
  logic [2:0] decide_uncorrectable;

  assign record_take = record_held_valid;
  assign done_take   = done_held;

  pmt_coi_decide u_decide (
      .clk              (clk),
      .reset            (reset),
      .clearing         (clearing),
      .clear_address    (clear_address),
      .decide_deadline  (cfg_output.decide_deadline),
      .time_shift       (cfg_output.time_shift),
      .trial_shift      (cfg_output.trial_shift),
      .beam_lost        (beam_lost),
      .beam_ahead       (beam_ahead),
      .record_take      (record_take),
      .record           (record_held),
      .record_chain     (chain_held),
      .done_take        (done_take),
      .done_beam        (done_beam_held),
      .done_block       (done_block_held),
      .item_valid       (item_valid),
      .item             (item),
      .item_lookup      (item_lookup),
      .item_address     (item_address),
      .item_pop         (item_pop),
      .queue_short      (queue_short),
      .scrub_tick       (scrub.tick),
      .ecc_corrected    (decide_corrected),
      .ecc_uncorrectable(decide_uncorrectable)
  );

  // ---------------------------------------------------------------------------
  // Credits for the host ring FIFO
  // ---------------------------------------------------------------------------
  // A record also leaves without credit when the queues are short of room or
  // after CREDIT_WAIT cycles, so a stalled host holds neither the search nor,
  // for long, the triggers. pmt_dma returns a credit for such a record even
  // when it drops it, so the count can go below zero.
  logic signed [     CREDIT_W-1:0] credits;
  logic                            credit_held;
  logic                            credit_open;
  logic                            record_sent;
  logic                            record_waiting;
  logic        [CREDIT_WAIT_W-1:0] wait_cycles;
  logic                            wait_over;

  assign credit_held    = credits > 0;
  assign credit_open    = credit_held || queue_short || wait_over;
  assign record_waiting = item_valid && item_lookup && !credit_held;

  always_ff @(posedge clk) begin
    if (reset) begin
      credits <= CREDIT_W'(RECORD_CREDITS);
    end else begin
      credits <= credits - CREDIT_W'(record_sent) + CREDIT_W'(record_out.credit);
    end
  end

  always_ff @(posedge clk) begin
    if (reset) begin
      wait_cycles <= '0;
      wait_over   <= 1'b0;
    end else if (!record_waiting || record_sent) begin
      wait_cycles <= '0;
      wait_over   <= 1'b0;
    end else if (!wait_over) begin
      wait_cycles <= wait_cycles + 1'b1;
      wait_over   <= wait_cycles == CREDIT_WAIT_W'(CREDIT_WAIT - 1);
    end
  end

  // ---------------------------------------------------------------------------
  // Event map
  // ---------------------------------------------------------------------------
  logic                         lookup_valid;
  map_address_t                 lookup_address;
  logic                         lookup_grant;
  logic                         map_result_valid;
  logic                         map_uncorrectable;
  logic                         map_damaged;
  logic                         map_used;
  block_t                       map_block;
  logic         [NUM_BEAMS-1:0] map_beams;
  logic                         mark_damaged;
  map_address_t                 damaged_address;
  beam_t                        damaged_beam;
  logic         [         15:0] damaged_block;
  logic                         map_corrected;
  logic                         map_uncorrectable_report;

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
      .lookup_valid        (lookup_valid),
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

  // ---------------------------------------------------------------------------
  // Veto and trigger
  // ---------------------------------------------------------------------------
  logic                             message_push;
  logic         [    MESSAGE_W-1:0] message;
  beam_t                            message_beam;
  logic                             message_room;
  logic         [COUNT_QUEUE_W-1:0] count_queue_count;
  logic                             count_push;
  count_event_t                     count_entry;
  logic                             decision_log;
  log_event_t                       decision_entry;
  logic                             decision_dropped;
  logic         [CHAIN_QUEUE_W-1:0] chain_queue_count;
  logic                             chain_count_push;
  count_event_t                     chain_count_entry;
  logic                             chain_corrected;
  logic                             chain_uncorrectable;
  logic                             trigger_sent;
  beam_t                            trigger_sent_beam;

  pmt_coi_judge u_judge (
      .clk                (clk),
      .reset              (reset),
      .clear_valid        (clearing && !reset),
      .clear_address      (clear_address),
      .veto_beams         (cfg_output.veto_beams),
      .trigger_holdoff    (cfg_output.trigger_holdoff),
      .item_valid         (item_valid),
      .item               (item),
      .item_lookup        (item_lookup),
      .item_address       (item_address),
      .item_pop           (item_pop),
      .credit_open        (credit_open),
      .record_sent        (record_sent),
      .lookup_valid       (lookup_valid),
      .lookup_address     (lookup_address),
      .lookup_grant       (lookup_grant),
      .map_result_valid   (map_result_valid),
      .map_uncorrectable  (map_uncorrectable),
      .map_used           (map_used),
      .map_damaged        (map_damaged),
      .map_block          (map_block),
      .map_beams          (map_beams),
      .out_valid          (record_out.valid),
      .out_record         (record_out.record),
      .message_push       (message_push),
      .message            (message),
      .message_beam       (message_beam),
      .message_room       (message_room),
      .count_queue_count  (count_queue_count),
      .count_push         (count_push),
      .count_entry        (count_entry),
      .chain_queue_count  (chain_queue_count),
      .chain_count_push   (chain_count_push),
      .chain_count_entry  (chain_count_entry),
      .decision_log       (decision_log),
      .decision_entry     (decision_entry),
      .decision_dropped   (decision_dropped),
      .scrub_tick         (scrub.tick),
      .chain_corrected    (chain_corrected),
      .chain_uncorrectable(chain_uncorrectable)
  );

  pmt_coi_trigger #(
      .QUEUE_MESSAGES(QUEUE_MESSAGES),
      .MESSAGE_BEATS (MESSAGE_BEATS)
  ) u_trigger (
      .clk                  (clk),
      .reset                (reset),
      .push                 (message_push),
      .message              (message),
      .message_beam         (message_beam),
      .room                 (message_room),
      .m_axis_trigger_tvalid(m_axis_trigger_tvalid),
      .m_axis_trigger_tready(m_axis_trigger_tready),
      .m_axis_trigger_tdata (m_axis_trigger_tdata),
      .m_axis_trigger_tlast (m_axis_trigger_tlast),
      .sent                 (trigger_sent),
      .sent_beam            (trigger_sent_beam)
  );

  // ---------------------------------------------------------------------------
  // Counters: trigger sends, then decisions, then chain events
  // ---------------------------------------------------------------------------
  count_event_t count_head;
  logic         count_head_valid;
  logic         count_pop;
  logic         count_room;
  count_event_t chain_head;
  logic         chain_head_valid;
  logic         chain_pop;
  logic         chain_room;

  pmt_sync_fifo #(
      .WIDTH($bits(count_event_t)),
      .DEPTH(COUNT_QUEUE_DEPTH)
  ) u_count_queue (
      .clk      (clk),
      .reset    (reset),
      .in_valid (count_push),
      .in_ready (count_room),
      .in_data  (count_entry),
      .out_valid(count_head_valid),
      .out_ready(count_pop),
      .out_data (count_head),
      .count    (count_queue_count)
  );

  pmt_sync_fifo #(
      .WIDTH($bits(count_event_t)),
      .DEPTH(CHAIN_QUEUE_DEPTH)
  ) u_chain_count_queue (
      .clk      (clk),
      .reset    (reset),
      .in_valid (chain_count_push),
      .in_ready (chain_room),
      .in_data  (chain_count_entry),
      .out_valid(chain_head_valid),
      .out_ready(chain_pop),
      .out_data (chain_head),
      .count    (chain_queue_count)
  );

  assign count_pop = count_head_valid && !trigger_sent;
  assign chain_pop = chain_head_valid && !trigger_sent && !count_head_valid;

  always_ff @(posedge clk) begin
    if (reset) begin
      count.valid <= 1'b0;
    end else begin
      count.valid <= trigger_sent || count_head_valid || chain_head_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (trigger_sent) begin
      count.counter <= COUNT_TRIGGERS_SENT;
      count.beam    <= trigger_sent_beam;
    end else if (count_head_valid) begin
      count.counter <= count_head.counter;
      count.beam    <= count_head.beam;
    end else begin
      count.counter <= chain_head.counter;
      count.beam    <= chain_head.beam;
    end
  end

  // ---------------------------------------------------------------------------
  // Error log
  // ---------------------------------------------------------------------------
  // A mark's entry goes first because marks never wait, and a decision's
  // entry waits in a one-entry register for a free cycle. Entries that find
  // the queue full or the register taken are dropped and reported.
  logic             waiting_log;
  log_event_t       waiting_entry;
  logic             waiting_take;
  logic             log_push;
  log_event_t       log_entry;
  logic             log_room;
  logic       [1:0] dropped_now;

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

  assign waiting_take = decision_log && (!waiting_log || !mark_damaged);
  assign dropped_now = 2'(log_push && !log_room) + 2'(decision_log && !waiting_take) +
      2'(decision_dropped);

  always_ff @(posedge clk) begin
    if (reset) begin
      waiting_log <= 1'b0;
      log_dropped <= '0;
    end else begin
      log_dropped <= dropped_now;
      if (waiting_take) begin
        waiting_log <= 1'b1;
      end else if (!mark_damaged) begin
        waiting_log <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (waiting_take) begin
      waiting_entry <= decision_entry;
    end
  end

  pmt_sync_fifo #(
      .WIDTH($bits(log_event_t)),
      .DEPTH(LOG_DEPTH)
  ) u_log_queue (
      .clk      (clk),
      .reset    (reset),
      .in_valid (log_push && log_room),
      .in_ready (log_room),
      .in_data  (log_entry),
      .out_valid(log.valid),
      .out_ready(log.ready),
      .out_data (log.event_entry),
      // Room comes from in_ready
      /* verilator lint_off PINCONNECTEMPTY */
      .count    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // ---------------------------------------------------------------------------
  // Records leave without their chain number
  // ---------------------------------------------------------------------------
  assign record_out.chain = '0;

  // Clustering is never paced
  assign record_in.credit = '0;

  // ---------------------------------------------------------------------------
  // ECC reports, every source of a cycle counted
  // ---------------------------------------------------------------------------
  pmt_scrub_report #(
      .SOURCES(5)
  ) u_scrub_report (
      .clk             (clk),
      .reset           (reset),
      .corrected_in    ({map_corrected, decide_corrected, chain_corrected}),
      .uncorrectable_in({map_uncorrectable_report, decide_uncorrectable, chain_uncorrectable}),
      .corrected       (scrub.corrected),
      .uncorrectable   (scrub.uncorrectable)
  );

endmodule
