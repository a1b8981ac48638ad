// =============================================================================
// pmt_cnd.sv : threshold, clustering and candidate records
// =============================================================================

module pmt_cnd
  import pmt_pkg::*;
(
    input logic                  clk,
    input logic                  reset,
    input pmt_pkg::cfg_search_t  cfg_search[2],
          pmt_box_if.sink        box,
          pmt_record_if.source   record,
          pmt_offer_if.source    offer,
          pmt_count_if.source    count,
          pmt_log_if.source      log,
          pmt_scrub_if.responder scrub,

    // RAM clear and beam-block retirement, to the register block
    output logic  cleared,
    output logic  block_retired,
    output beam_t retired_beam,
    output logic  retired_bank
);

  // Ports closed by reset follow it one cycle later from this flop, so that
  // no output depends on the reset input through logic
  logic reset_held;

  always_ff @(posedge clk) begin
    reset_held <= reset;
  end

  localparam int INDEX_W = $clog2(OPEN_CLUSTERS);
  localparam int OUTPUT_DEPTH = 4;
  localparam int LOG_DEPTH = 4;
  localparam int LOG_COUNT_W = $clog2(LOG_DEPTH + 1);

  localparam logic [7:0] LOG_TABLE_FULL = 8'h01;
  localparam logic [7:0] LOG_TABLE_ECC = 8'h02;

  localparam logic [COUNTER_ID_W-1:0] COUNT_CLUSTERS_OPENED = 8'd0;
  localparam logic [COUNTER_ID_W-1:0] COUNT_EVENTS_DROPPED = 8'd1;
  localparam logic [COUNTER_ID_W-1:0] COUNT_RECORDS = 8'd2;
  localparam logic [COUNTER_ID_W-1:0] COUNT_TABLE_WORDS_LOST = 8'd3;

  typedef struct packed {
    beam_t                 beam;
    block_t                block;
    logic                  bank;
    logic                  epoch_start;
    fine_trial_t           trial;
    sample_index_t sample;
    width_index_t          width_index;
    snr_t                  snr;
    logic                  snr_valid;
    logic [FRACTION_W-1:0] valid_fraction;
    logic                  first;
    logic                  last;
  } result_t;

  typedef enum logic [2:0] {
    STATE_RUN,
    STATE_DRAIN,
    STATE_SWAP,
    STATE_CLOSE_START,
    STATE_ORDER,
    STATE_EMIT,
    STATE_FINISH
  } state_t;

  // ---------------------------------------------------------------------------
  // Input queue
  // ---------------------------------------------------------------------------
  result_t result_in;
  result_t head;
  logic    head_valid;
  logic    queue_valid;
  logic    clearing;
  logic    input_ready;
  logic    pop;
  logic [1:0] input_count;

  assign result_in = '{
          beam: box.beam,
          block: box.block,
          bank: box.bank,
          epoch_start: box.epoch_start,
          trial: box.trial,
          sample : box.sample,
          width_index: box.width_index,
          snr: box.snr,
          snr_valid: box.snr_valid,
          valid_fraction: box.valid_fraction,
          first: box.first,
          last: box.last
      };

  pmt_sync_fifo #(
      .WIDTH($bits(result_t)),
      .DEPTH(2)
  ) u_input_queue (
      .clk      (clk),
      .reset    (reset),
      .in_valid (box.valid && !reset_held),
      .in_ready (input_ready),
      .in_data  (result_in),
      .out_valid(queue_valid),
      .out_ready(pop),
      .out_data (head),
      .count    (input_count)
  );

  assign box.ready  = input_ready && !reset_held;
  assign head_valid = queue_valid && !clearing;

  // ---------------------------------------------------------------------------
  // Control state
  // ---------------------------------------------------------------------------
  state_t                     state;
  logic                       head_prepared;
  logic                       table_loaded;
  beam_t                      table_beam;
  logic                       table_valid    [    NUM_BEAMS];
  logic                       flush;
  block_t                     close_block;
  logic                       close_bank;
  logic   [             15:0] block_drops;
  logic   [OPEN_CLUSTERS-1:0] closing;
  logic   [        INDEX_W:0] emit_rank;
  logic   [        INDEX_W:0] emit_total;
  logic   [        INDEX_W:0] swap_index;
  logic                       swap_save;
  logic                       swap_restore;
  beam_t                      swap_beam;
  logic   [OPEN_CLUSTERS-1:0] lost_mask;
  logic   [OPEN_CLUSTERS-1:0] lost_mask_next;
  logic                       slot_lost;
  logic   [  LOG_COUNT_W-1:0] log_count;
  logic                       log_room;
  logic                       order_start;
  logic                       order_done;
  logic   [      INDEX_W-1:0] rank           [OPEN_CLUSTERS];
  logic                       emit;
  logic   [OPEN_CLUSTERS-1:0] emit_select;
  logic                       emit_room;

  assign log_room = int'(log_count) < LOG_DEPTH;

  assign pop = state == STATE_RUN && head_valid && (!head.first || head_prepared);

  // ---------------------------------------------------------------------------
  // Event preparation
  // ---------------------------------------------------------------------------
  snr_t                  candidate_threshold;
  logic           [15:0] trial_gap;
  logic           [ 7:0] time_gap;
  logic                  event_valid;
  cluster_event_t        event_entry;
  seq_t                  head_peak;
  seq_t                  head_start;
  logic           [15:0] start_back;

  assign candidate_threshold = cfg_search[head.bank].detect.candidate_threshold;
  assign trial_gap           = cfg_search[head.bank].detect.cluster_trial_gap;
  assign time_gap            = cfg_search[head.bank].detect.cluster_time_gap;
  assign head_peak           = {head.block, head.sample};
  assign head_start          = head_peak - ((32'd1 << head.width_index) - 32'd1);
  assign start_back          = (16'd1 << head.width_index) - 16'd1 + 16'(time_gap);

  always_ff @(posedge clk) begin
    if (reset) begin
      event_valid <= 1'b0;
    end else begin
      event_valid <= pop && head.snr_valid && head.snr >= candidate_threshold;
    end
  end

  always_ff @(posedge clk) begin
    if (pop) begin
      event_entry <= '{
          peak_seq: head_peak,
          start_seq: head_start,
          start_limit: head_peak - 32'(start_back),
          end_limit: head_peak + 32'(time_gap),
          trial: head.trial,
          trial_low: $signed(18'(head.trial) - 18'(trial_gap)),
          trial_high: $signed(18'(head.trial) + 18'(trial_gap)),
          width_index: head.width_index,
          snr: head.snr,
          fraction: head.valid_fraction
      };
    end
  end

  // ---------------------------------------------------------------------------
  // Cluster table
  // ---------------------------------------------------------------------------
  cluster_t                     slots              [OPEN_CLUSTERS];
  cluster_t                     selected;
  logic     [OPEN_CLUSTERS-1:0] read_select;
  logic     [OPEN_CLUSTERS-1:0] pivot_select;
  chain_t                       release_chain;
  logic                         event_opened;
  logic                         event_continuation;
  logic                         event_dropped;
  logic                         table_load;
  cluster_t                     table_load_value;
  logic                         free_closed;
  logic                         close_slots;
  logic                         free_all;

  pmt_cnd_table u_table (
      .clk               (clk),
      .reset             (reset),
      .event_valid       (event_valid),
      .event_entry       (event_entry),
      .event_opened      (event_opened),
      .event_continuation(event_continuation),
      .event_dropped     (event_dropped),
      .load              (table_load),
      .load_index        (INDEX_W'(swap_index - 1'b1)),
      .load_value        (table_load_value),
      .free_closed       (free_closed),
      .close             (close_slots),
      .close_mask        (closing),
      .free_all          (free_all),
      .release_select    (emit ? emit_select : '0),
      .release_chain     (release_chain),
      .read_select       (read_select),
      .selected          (selected),
      .slots             (slots)
  );

  pmt_cnd_order u_order (
      .clk         (clk),
      .reset       (reset),
      .start       (order_start),
      .closing     (closing),
      .slots       (slots),
      .pivot_select(pivot_select),
      .pivot_seq   (selected.peak_seq),
      .pivot_trial (selected.peak_trial),
      .done        (order_done),
      .rank        (rank)
  );

  // One reader of the slots per state: the save, the rank pivot or the release
  always_comb begin
    read_select = pivot_select;
    if (state == STATE_SWAP && !swap_index[INDEX_W]) begin
      read_select = OPEN_CLUSTERS'(1) << swap_index[INDEX_W-1:0];
    end else if (state == STATE_EMIT) begin
      read_select = emit_select;
    end
  end

  // ---------------------------------------------------------------------------
  // Saved tables, one word per slot
  // ---------------------------------------------------------------------------
  logic restore_pending;

  assign restore_pending = state == STATE_SWAP && swap_index != '0;
  assign table_load      = restore_pending;

  pmt_cnd_save u_save (
      .clk            (clk),
      .reset          (reset),
      .save_write     (state == STATE_SWAP && swap_save && !swap_index[INDEX_W]),
      .save_beam      (table_beam),
      .save_word      (selected),
      .restore_read   (state == STATE_SWAP && swap_restore && !swap_index[INDEX_W]),
      .restore_beam   (swap_beam),
      .restore_pending(restore_pending),
      .restore_kept   (swap_restore),
      .slot_index     (swap_index[INDEX_W-1:0]),
      .load_value     (table_load_value),
      .slot_lost      (slot_lost),
      .clearing       (clearing),
      .scrub          (scrub)
  );

  assign cleared = !clearing;

  always_comb begin
    lost_mask_next = lost_mask;
    if (slot_lost) begin
      lost_mask_next[INDEX_W'(swap_index-1'b1)] = 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Sequencing of swaps, flushes and block ends
  // ---------------------------------------------------------------------------
  logic [OPEN_CLUSTERS-1:0] open_slots;
  logic [OPEN_CLUSTERS-1:0] old_peaks;

  always_comb begin
    for (int i = 0; i < OPEN_CLUSTERS; i++) begin
      open_slots[i] = slots[i].state == CLUSTER_OPEN;
      old_peaks[i]  = slots[i].peak_seq[SEQ_W-1:SAMPLE_INDEX_W] != close_block;
    end
  end

  assign free_closed = state == STATE_CLOSE_START && !flush;
  assign close_slots = state == STATE_FINISH && !flush;
  assign free_all    = state == STATE_FINISH && flush;
  assign order_start = state == STATE_CLOSE_START;

  always_ff @(posedge clk) begin
    if (reset) begin
      state         <= STATE_RUN;
      head_prepared <= 1'b0;
      table_loaded  <= 1'b0;
      table_beam    <= '0;
      flush         <= 1'b0;
      swap_index    <= '0;
      swap_save     <= 1'b0;
      swap_restore  <= 1'b0;
      swap_beam     <= '0;
      lost_mask     <= '0;
      emit_rank     <= '0;
      emit_total    <= '0;
      closing       <= '0;
      for (int b = 0; b < NUM_BEAMS; b++) begin
        table_valid[b] <= 1'b0;
      end
    end else begin
      case (state)
        STATE_RUN: begin
          if (pop) begin
            if (head.first) begin
              head_prepared <= 1'b0;
            end
            if (head.last) begin
              state <= STATE_DRAIN;
            end
          end else if (head_valid && head.first && !head_prepared && !event_valid) begin
            if (!table_loaded || table_beam != head.beam) begin
              if (log_room) begin
                state        <= STATE_SWAP;
                swap_index   <= '0;
                swap_save    <= table_loaded;
                swap_restore <= table_valid[head.beam];
                swap_beam    <= head.beam;
                lost_mask    <= '0;
              end
            end else if (head.epoch_start) begin
              state <= STATE_CLOSE_START;
              flush <= 1'b1;
            end else begin
              head_prepared <= 1'b1;
            end
          end
        end

        STATE_DRAIN: begin
          if (log_room) begin
            state <= STATE_CLOSE_START;
            flush <= 1'b0;
          end
        end

        STATE_SWAP: begin
          swap_index <= swap_index + 1'b1;
          lost_mask  <= lost_mask_next;
          if (int'(swap_index) == OPEN_CLUSTERS) begin
            table_loaded           <= 1'b1;
            table_beam             <= swap_beam;
            table_valid[swap_beam] <= 1'b1;
            if (head.epoch_start) begin
              state <= STATE_CLOSE_START;
              flush <= 1'b1;
            end else begin
              state         <= STATE_RUN;
              head_prepared <= 1'b1;
            end
          end
        end

        STATE_CLOSE_START: begin
          closing <= flush ? open_slots : (open_slots & old_peaks);
          state   <= STATE_ORDER;
        end

        STATE_ORDER: begin
          emit_rank  <= '0;
          emit_total <= (INDEX_W + 1)'(unsigned'($countones(closing)));
          if (order_done) begin
            state <= STATE_EMIT;
          end
        end

        STATE_EMIT: begin
          if (emit_rank == emit_total) begin
            state <= STATE_FINISH;
          end else if (emit) begin
            emit_rank <= emit_rank + 1'b1;
          end
        end

        STATE_FINISH: begin
          state <= STATE_RUN;
          if (flush) begin
            head_prepared <= 1'b1;
          end
        end

        default: begin
          state <= STATE_RUN;
        end
      endcase
    end
  end

  // Block of the beam-block being ended, or of the epoch start being flushed
  always_ff @(posedge clk) begin
    if (pop && head.last) begin
      close_block <= head.block;
      close_bank  <= head.bank;
    end else if (state == STATE_RUN && !pop && head_valid && head.first && head.epoch_start) begin
      close_block <= head.block;
      close_bank  <= head.bank;
    end
  end

  // ---------------------------------------------------------------------------
  // Record and offer of the closing slot with the current rank
  // ---------------------------------------------------------------------------
  cluster_t                              emit_slot;
  logic                                  record_room;
  logic                                  offer_room;
  logic     [$clog2(OUTPUT_DEPTH+1)-1:0] record_count;
  logic     [$clog2(OUTPUT_DEPTH+1)-1:0] offer_count;

  always_comb begin
    for (int i = 0; i < OPEN_CLUSTERS; i++) begin
      emit_select[i] = closing[i] && rank[i] == emit_rank[INDEX_W-1:0];
    end
  end

  assign emit_slot = selected;
  assign emit_room = record_room && offer_room;
  assign emit      = state == STATE_EMIT && emit_rank != emit_total && emit_room;

  pmt_cnd_release #(
      .OUTPUT_DEPTH(OUTPUT_DEPTH)
  ) u_release (
      .clk              (clk),
      .reset            (reset),
      .emit             (emit),
      .emit_slot        (emit_slot),
      .table_beam       (table_beam),
      .trigger_threshold(cfg_search[close_bank].detect.trigger_threshold),
      .event_dropped    (event_dropped),
      .release_chain    (release_chain),
      .record_room      (record_room),
      .offer_room       (offer_room),
      .record_count     (record_count),
      .offer_count      (offer_count),
      .record_valid     (record.valid),
      .record_ready     (record.ready),
      .record_chain     (record.chain),
      .record_entry     (record.record),
      .offer_valid      (offer.offer_valid),
      .offer_ready      (offer.offer_ready),
      .offer_entry      (offer.offer)
  );

  // ---------------------------------------------------------------------------
  // Table-full drops of the beam-block
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (reset) begin
      block_drops <= '0;
    end else begin
      if (event_dropped && block_drops != 16'hFFFF) begin
        block_drops <= block_drops + 1'b1;
      end
      if (state == STATE_FINISH && !flush) begin
        block_drops <= '0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Event marks and end of block
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (reset) begin
      offer.mark_valid <= 1'b0;
      offer.block_done <= 1'b0;
      block_retired    <= 1'b0;
    end else begin
      offer.mark_valid <= event_valid;
      offer.block_done <= state == STATE_FINISH && !flush;
      block_retired    <= state == STATE_FINISH && !flush;
    end
  end

  always_ff @(posedge clk) begin
    offer.mark <= '{beam: table_beam, seq: event_entry.peak_seq, trial: event_entry.trial};
    offer.done_beam <= table_beam;
    offer.done_block <= close_block;
    retired_beam <= table_beam;
    retired_bank <= close_bank;
  end

  // ---------------------------------------------------------------------------
  // Counters, one source per phase
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (reset) begin
      count.valid <= 1'b0;
    end else begin
      count.valid <= event_opened || event_dropped || emit || slot_lost;
    end
  end

  always_ff @(posedge clk) begin
    if (event_opened) begin
      count.counter <= COUNT_CLUSTERS_OPENED;
      count.beam    <= table_beam;
    end else if (event_dropped) begin
      count.counter <= COUNT_EVENTS_DROPPED;
      count.beam    <= table_beam;
    end else if (emit) begin
      count.counter <= COUNT_RECORDS;
      count.beam    <= table_beam;
    end else begin
      count.counter <= COUNT_TABLE_WORDS_LOST;
      count.beam    <= swap_beam;
    end
  end

  // ---------------------------------------------------------------------------
  // Error log
  // ---------------------------------------------------------------------------
  logic       log_push;
  log_event_t log_entry;
  logic       log_room_now;

  always_comb begin
    log_push = 1'b0;
    log_entry = '{
        unit: UNIT_CND,
        code: LOG_TABLE_FULL,
        beam: 8'(table_beam),
        info: {block_drops, close_block[15:0]}
    };
    if (state == STATE_FINISH && !flush && block_drops != '0) begin
      log_push = 1'b1;
    end
    if (state == STATE_SWAP && int'(swap_index) == OPEN_CLUSTERS) begin
      log_entry = '{
          unit: UNIT_CND,
          code: LOG_TABLE_ECC,
          beam: 8'(swap_beam),
          info: {lost_mask_next, head.block[15:0]}
      };
      log_push = lost_mask_next != '0;
    end
  end

  pmt_sync_fifo #(
      .WIDTH($bits(log_event_t)),
      .DEPTH(LOG_DEPTH)
  ) u_log_queue (
      .clk      (clk),
      .reset    (reset),
      .in_valid (log_push),
      .in_ready (log_room_now),
      .in_data  (log_entry),
      .out_valid(log.valid),
      .out_ready(log.ready),
      .out_data (log.event_entry),
      .count    (log_count)
  );

endmodule
