// =============================================================================
// pmt_rob.sv : reorder window over a shared buffer pool
// =============================================================================

module pmt_rob
  import pmt_pkg::*;
(
    input  logic                                  clk,
    input  logic                                  reset,
    input  cfg_reorder_t                          cfg_reorder,
    input  logic                                  commit_pending,
    input  block_t                                commit_block,
    input  logic                                  commit_new_epoch,
    input  logic                                  current_bank,
    output logic                                  commit_passed,
    output logic                  [NUM_BEAMS-1:0] beam_lost,
    output logic                  [NUM_BEAMS-1:0] beam_ahead,
           pmt_pkt_if.sink                        pkt,
           pmt_slot_if.source                     slot,
           pmt_count_if.source                    count,
           pmt_log_if.source                      log,
           pmt_scrub_if.responder                 scrub
);

  localparam int POOL_ADDR_W = $clog2(POOL_BUFFERS * (NUM_CHANNELS / 8));
  localparam int QUEUE_W = BEAM_W + SEQ_W + BUFFER_W + CHANNEL_BLOCKS;
  localparam int COUNT_W = $clog2(POOL_BUFFERS + 1);

  localparam logic [COUNTER_ID_W-1:0] COUNT_SLOT_FLAGGED = 8'd8;
  localparam logic [COUNTER_ID_W-1:0] COUNT_BEAM_LOST = 8'd9;
  localparam logic [COUNTER_ID_W-1:0] COUNT_STREAM_RESYNC = 8'd10;
  localparam logic [COUNTER_ID_W-1:0] COUNT_FREE_ERROR = 8'd11;
  localparam logic [COUNTER_ID_W-1:0] COUNT_LOG_DROPPED = 8'd12;
  localparam logic [7:0] LOG_BEAM_LOST = 8'd1;
  localparam logic [COUNTER_ID_W-1:0] COUNT_QUARANTINE = 8'd13;
  localparam logic [COUNTER_ID_W-1:0] COUNT_POOL_REBUILD = 8'd14;
  localparam logic [7:0] LOG_FREE_ERROR = 8'd4;
  localparam logic [7:0] LOG_QUARANTINE = 8'd6;
  localparam logic [7:0] LOG_POOL_REBUILD = 8'd7;
  localparam int QUARANTINE_FREE_LIST = 0;
  localparam int QUARANTINE_QUEUE = 1;
  localparam int QUARANTINE_QUEUE_UNKNOWN = 2;

  // ---------------------------------------------------------------------------
  // Window and decisions
  // ---------------------------------------------------------------------------
  logic                         free_list_valid;
  buffer_t                      free_list_buffer;
  logic                         free_list_pop;
  logic    [        BUFFER_W:0] pool_cleared;
  logic                         pool_rebuild;
  logic                         buffer_taken;
  logic                         spare_held;
  logic    [        BUFFER_W:0] buffers_used;
  logic                         pool_write_enable;
  logic    [   POOL_ADDR_W-1:0] pool_write_address;
  logic    [              63:0] pool_write_data;
  logic                         queue_push;
  beam_t                        queue_push_beam;
  seq_t                         queue_push_seq;
  buffer_t                      queue_push_buffer;
  logic    [CHANNEL_BLOCKS-1:0] queue_push_present;
  logic                         synced;
  seq_t                         walk_seq           [NUM_BEAMS];
  logic                         walk_jump          [NUM_BEAMS];
  seq_t                         head_seq           [NUM_BEAMS];
  logic                         emit_jumping;
  logic                         resync_fire;
  logic                         resync_first;
  seq_t                         resync_start;
  logic                         rejoin_fire;
  beam_t                        rejoin_beam;
  seq_t                         rejoin_seq;
  logic                         decide_valid;
  logic    [  COUNTER_ID_W-1:0] decide_counter;
  beam_t                        decide_beam;
  logic                         decide_log_valid;
  logic    [               7:0] decide_log_code;
  logic    [              31:0] decide_log_info;
  logic                         lost_valid;
  beam_t                        lost_beam;
  seq_t                         lost_head;
  logic                         lost_ready;

  pmt_rob_window u_window (
      .clk               (clk),
      .reset             (reset),
      .cfg_reorder       (cfg_reorder),
      .pkt_start         (pkt.start),
      .pkt_beam          (pkt.beam),
      .pkt_block         (pkt.channel_block),
      .pkt_seq           (pkt.seq),
      .pkt_word_valid    (pkt.word_valid),
      .pkt_word          (pkt.word),
      .pkt_done          (pkt.done),
      .pkt_good          (pkt.good),
      .free_list_valid   (free_list_valid),
      .free_list_buffer  (free_list_buffer),
      .free_list_pop     (free_list_pop),
      .pool_cleared      (pool_cleared),
      .pool_rebuild      (pool_rebuild),
      .buffer_taken      (buffer_taken),
      .spare_held        (spare_held),
      .buffers_used      (buffers_used),
      .pool_write_enable (pool_write_enable),
      .pool_write_address(pool_write_address),
      .pool_write_data   (pool_write_data),
      .queue_push        (queue_push),
      .queue_beam        (queue_push_beam),
      .queue_seq         (queue_push_seq),
      .queue_buffer      (queue_push_buffer),
      .queue_present     (queue_push_present),
      .synced            (synced),
      .walk_seq          (walk_seq),
      .walk_jump         (walk_jump),
      .head_seq          (head_seq),
      .emit_jumping      (emit_jumping),
      .resync_fire       (resync_fire),
      .resync_first      (resync_first),
      .resync_start      (resync_start),
      .rejoin_fire       (rejoin_fire),
      .rejoin_beam       (rejoin_beam),
      .rejoin_seq        (rejoin_seq),
      .decide_valid      (decide_valid),
      .decide_counter    (decide_counter),
      .decide_beam       (decide_beam),
      .decide_log_valid  (decide_log_valid),
      .decide_log_code   (decide_log_code),
      .decide_log_info   (decide_log_info),
      .lost_valid        (lost_valid),
      .lost_beam         (lost_beam),
      .lost_head         (lost_head),
      .lost_ready        (lost_ready),
      .beam_lost         (beam_lost),
      .beam_ahead        (beam_ahead)
  );

  // ---------------------------------------------------------------------------
  // Data queue and emitter
  // ---------------------------------------------------------------------------
  logic                         queue_valid;
  logic    [       QUEUE_W-1:0] queue_head;
  logic                         queue_pop;
  logic    [       COUNT_W-1:0] queue_count;
  logic                         queue_error;
  logic                         queue_head_error;
  logic                         queue_discard;
  logic                         tag_valid;
  beam_t                        tag_beam;
  logic                         tag_head_error;
  logic                         tag_error;
  logic                         tag_corrected;
  logic                         discard_ready;
  logic                         queue_corrected;
  logic                         pool_corrected;
  beam_t                        queue_beam;
  seq_t                         queue_seq;
  buffer_t                      queue_buffer;
  logic    [CHANNEL_BLOCKS-1:0] queue_present;
  logic                         flagged_valid;
  beam_t                        flagged_beam;
  logic                         flagged_taken;
  logic    [               3:0] scrub_corrected;
  logic    [               3:0] scrub_uncorrectable;

  assign {queue_beam, queue_seq, queue_buffer, queue_present} = queue_head;

  pmt_rob_fifo #(
      .WIDTH(QUEUE_W),
      .DEPTH(POOL_BUFFERS)
  ) u_queue (
      .clk(clk),
      .reset(reset),
      .push(queue_push),
      .push_data({queue_push_beam, queue_push_seq, queue_push_buffer, queue_push_present}),
      .pop(queue_pop),
      .flush(1'b0),
      .head_valid(queue_valid),
      .head_data(queue_head),
      .head_error(queue_head_error),
      .count(queue_count),
      .corrected(queue_corrected),
      .error(queue_error),
      .scrub_tick(scrub.tick),
      .scrub_corrected(scrub_corrected[0]),
      .scrub_uncorrectable(scrub_uncorrectable[0])
  );

  // A second copy of each entry's beam, so that an entry lost to a double-bit
  // error can still be charged to its beam
  pmt_rob_fifo #(
      .WIDTH(BEAM_W),
      .DEPTH(POOL_BUFFERS)
  ) u_queue_tag (
      .clk                (clk),
      .reset              (reset),
      .push               (queue_push),
      .push_data          (queue_push_beam),
      .pop                (queue_pop),
      .flush              (1'b0),
      .head_valid         (tag_valid),
      .head_data          (tag_beam),
      .head_error         (tag_head_error),
      .count              (),
      .corrected          (tag_corrected),
      .error              (tag_error),
      .scrub_tick         (scrub.tick),
      .scrub_corrected    (scrub_corrected[3]),
      .scrub_uncorrectable(scrub_uncorrectable[3])
  );

  pmt_rob_emit u_emit (
      .clk             (clk),
      .reset           (reset),
      .synced          (synced),
      .walk_seq        (walk_seq),
      .walk_jump       (walk_jump),
      .head_seq        (head_seq),
      .resync_fire     (resync_fire),
      .resync_first    (resync_first),
      .resync_start    (resync_start),
      .rejoin_fire     (rejoin_fire),
      .rejoin_beam     (rejoin_beam),
      .rejoin_seq      (rejoin_seq),
      .emit_jumping    (emit_jumping),
      .queue_push      (queue_push),
      .queue_push_beam (queue_push_beam),
      .queue_valid     (queue_valid),
      .queue_empty     (queue_count == '0),
      .queue_beam      (queue_beam),
      .queue_seq       (queue_seq),
      .queue_buffer    (queue_buffer),
      .queue_present   (queue_present),
      .queue_error     (queue_head_error),
      .queue_tag_beam  (tag_beam),
      .queue_tag_error (tag_head_error),
      .discard_ready   (discard_ready),
      .queue_pop       (queue_pop),
      .queue_discard   (queue_discard),
      .commit_pending  (commit_pending),
      .commit_block    (commit_block),
      .commit_new_epoch(commit_new_epoch),
      .current_bank    (current_bank),
      .commit_passed   (commit_passed),
      .token_valid     (slot.valid),
      .token           (slot.token),
      .token_ready     (slot.ready),
      .flagged_valid   (flagged_valid),
      .flagged_beam    (flagged_beam),
      .flagged_taken   (flagged_taken)
  );

  // ---------------------------------------------------------------------------
  // Buffer returns and the free list
  // ---------------------------------------------------------------------------
  // A buffer belongs to pmt_nrm from its token to its return, and only such a return is accepted.
  logic [POOL_BUFFERS-1:0] at_consumer;
  logic                    free_accept;
  logic                    free_reject;
  logic                    free_error;
  logic                    free_corrected;
  logic [     COUNT_W-1:0] free_count;
  logic                    free_head_valid;
  logic                    free_head_error;
  logic                    free_discard;

  assign free_accept = slot.free_valid && at_consumer[slot.free_buffer];
  assign free_reject = slot.free_valid && !at_consumer[slot.free_buffer];

  always_ff @(posedge clk) begin
    if (reset) begin
      at_consumer <= '0;
    end else begin
      if (slot.valid && slot.ready && slot.token.has_buffer) begin
        at_consumer[slot.token.buffer] <= 1'b1;
      end
      if (free_accept) begin
        at_consumer[slot.free_buffer] <= 1'b0;
      end
    end
  end

  pmt_rob_fifo #(
      .WIDTH(BUFFER_W),
      .DEPTH(POOL_BUFFERS)
  ) u_free_list (
      .clk                (clk),
      .reset              (reset),
      .push               (free_accept),
      .push_data          (slot.free_buffer),
      .pop                (free_list_pop || free_discard),
      .flush              (pool_rebuild),
      .head_valid         (free_head_valid),
      .head_data          (free_list_buffer),
      .head_error         (free_head_error),
      .count              (free_count),
      .corrected          (free_corrected),
      .error              (free_error),
      .scrub_tick         (scrub.tick),
      .scrub_corrected    (scrub_corrected[1]),
      .scrub_uncorrectable(scrub_uncorrectable[1])
  );

  // ---------------------------------------------------------------------------
  // Quarantine
  // ---------------------------------------------------------------------------
  // A free list or queue entry with a double-bit error is dropped, so its
  // buffer leaves use until the next pool rebuild. A queue entry's slot then
  // leaves flagged. A drop waits until the count and log of the previous one
  // are out.
  localparam int COUNT_SOURCES = 9;

  logic [COUNT_SOURCES-1:0] count_grant;
  logic free_count_pending;
  logic free_log_pending;
  logic queue_count_pending;
  logic queue_log_pending;
  beam_t queue_drop_beam;
  logic queue_drop_known;

  assign free_list_valid = free_head_valid && !free_head_error;
  assign free_discard    = free_head_valid && free_head_error && !free_count_pending && !free_log_pending;
  assign discard_ready = !queue_count_pending && !queue_log_pending;

  // Rebuild of the pool, which returns the quarantined buffers
  logic               rebuild_count_pending;
  logic               rebuild_log_pending;
  logic [COUNT_W-1:0] rebuild_buffers;
  logic [COUNT_W-1:0] rebuilt_buffers;
  logic               rebuild_hold;

  assign rebuild_hold = free_count_pending || free_log_pending || queue_count_pending ||
      queue_log_pending || rebuild_count_pending || rebuild_log_pending;

  pmt_rob_rebuild u_rebuild (
      .clk            (clk),
      .reset          (reset),
      .buffers_used   (buffers_used),
      .pool_cleared   (pool_cleared),
      .free_count     (free_count),
      .spare_held     (spare_held),
      .buffer_taken   (buffer_taken),
      .free_discard   (free_discard),
      .queue_discard  (queue_discard),
      .reports_pending(rebuild_hold),
      .rebuild        (pool_rebuild),
      .rebuild_buffers(rebuild_buffers)
  );

  // ---------------------------------------------------------------------------
  // Buffer pool
  // ---------------------------------------------------------------------------
  pmt_rob_pool u_pool (
      .clk                (clk),
      .reset              (reset),
      .write_enable       (pool_write_enable),
      .write_address      (pool_write_address),
      .write_data         (pool_write_data),
      .read_valid         (slot.read_valid),
      .read_buffer        (slot.read_buffer),
      .read_word          (slot.read_word),
      .read_data_valid    (slot.read_data_valid),
      .read_data          (slot.read_data),
      .read_error         (slot.read_error),
      .read_corrected     (pool_corrected),
      .cleared_buffers    (pool_cleared),
      .scrub_tick         (scrub.tick),
      .scrub_corrected    (scrub_corrected[2]),
      .scrub_uncorrectable(scrub_uncorrectable[2])
  );

  // Reports of the four RAMs leave one per cycle, so each one counts
  logic [7:0] ecc_fixes;
  logic [7:0] ecc_losses;

  assign ecc_fixes = {
    scrub_corrected, queue_corrected, free_corrected, pool_corrected, tag_corrected
  };
  assign ecc_losses = {scrub_uncorrectable, queue_error, free_error, tag_error, 1'b0};

  pmt_scrub_report #(
      .SOURCES(8)
  ) u_scrub_report (
      .clk             (clk),
      .reset           (reset),
      .corrected_in    (ecc_fixes),
      .uncorrectable_in(ecc_losses),
      .corrected       (scrub.corrected),
      .uncorrectable   (scrub.uncorrectable)
  );

  // ---------------------------------------------------------------------------
  // Log events: a return error, a quarantine, a decision, then a lost beam
  // ---------------------------------------------------------------------------
  logic       [             2:0] log_fill;
  logic                          log_in_valid;
  logic                          log_in_ready;
  log_event_t                    log_in;
  logic                          log_drop;
  beam_t                         log_drop_beam;
  logic                          decide_log_pending;
  log_event_t                    decide_log_event;
  logic                          free_error_pending;
  logic                          log_drop_pending;
  beam_t                         log_drop_pending_beam;
  logic                          decide_pending;
  logic       [COUNTER_ID_W-1:0] decide_pending_counter;
  beam_t                         decide_pending_beam;
  logic                          resync_pending;
  beam_t                         resync_pending_beam;
  logic                          lost_pending;
  beam_t                         lost_pending_beam;
  logic                          decide_log_take;
  logic                          lost_take;
  logic                          log_blocked;
  logic                          free_log_take;
  logic                          queue_log_take;
  logic                          rebuild_log_take;

  // An event that would be dropped while an earlier drop is still uncounted waits
  assign log_blocked = !log_in_ready && log_drop_pending;
  assign free_log_take = free_log_pending && !free_reject && !log_blocked;
  assign queue_log_take = queue_log_pending && !free_reject && !free_log_pending && !log_blocked;
  assign decide_log_take = decide_log_pending && !free_reject && !free_log_pending
      && !queue_log_pending;
  assign lost_take = lost_valid && !free_reject && !free_log_pending && !queue_log_pending
      && !decide_log_pending && !lost_pending && !log_blocked;
  assign lost_ready = lost_take;
  assign rebuild_log_take = rebuild_log_pending && !free_reject && !free_log_pending &&
      !queue_log_pending && !decide_log_pending && !lost_valid && log_in_ready;

  always_comb begin
    log_in_valid = 1'b0;
    log_in       = '{unit: UNIT_ROB, code: LOG_FREE_ERROR, beam: 8'd0, info: 32'(slot.free_buffer)};
    if (free_reject) begin
      log_in_valid = 1'b1;
    end else if (free_log_pending) begin
      log_in_valid = free_log_take;
      log_in = '{
          unit: UNIT_ROB,
          code: LOG_QUARANTINE,
          beam: 8'd0,
          info: 32'(QUARANTINE_FREE_LIST)
      };
    end else if (queue_log_pending) begin
      log_in_valid = queue_log_take;
      log_in = '{
          unit: UNIT_ROB,
          code: LOG_QUARANTINE,
          beam: 8'(queue_drop_beam),
          info: queue_drop_known ? 32'(QUARANTINE_QUEUE) : 32'(QUARANTINE_QUEUE_UNKNOWN)
      };
    end else if (decide_log_pending) begin
      log_in_valid = 1'b1;
      log_in       = decide_log_event;
    end else if (lost_valid) begin
      log_in_valid = lost_take;
      log_in       = '{unit: UNIT_ROB, code: LOG_BEAM_LOST, beam: 8'(lost_beam), info: lost_head};
    end else if (rebuild_log_pending) begin
      log_in_valid = rebuild_log_take;
      log_in = '{
          unit: UNIT_ROB,
          code: LOG_POOL_REBUILD,
          beam: 8'd0,
          info: 32'(rebuilt_buffers)
      };
    end
  end

  assign log_drop      = log_in_valid && !log_in_ready;
  assign log_drop_beam = beam_t'(log_in.beam);

  always_ff @(posedge clk) begin
    if (reset) begin
      decide_log_pending <= 1'b0;
      decide_log_event   <= '0;
    end else begin
      if (decide_log_take) begin
        decide_log_pending <= 1'b0;
      end
      if (decide_log_valid) begin
        decide_log_pending <= 1'b1;
        decide_log_event <= '{
            unit: UNIT_ROB,
            code: decide_log_code,
            beam: 8'(decide_beam),
            info: decide_log_info
        };
      end
    end
  end

  always_ff @(posedge clk) begin
    if (reset) begin
      free_count_pending    <= 1'b0;
      free_log_pending      <= 1'b0;
      queue_count_pending   <= 1'b0;
      queue_log_pending     <= 1'b0;
      queue_drop_beam       <= '0;
      queue_drop_known      <= 1'b0;
      rebuild_count_pending <= 1'b0;
      rebuild_log_pending   <= 1'b0;
      rebuilt_buffers       <= '0;
    end else begin
      if (count_grant[2]) begin
        free_count_pending <= 1'b0;
      end
      if (free_log_take) begin
        free_log_pending <= 1'b0;
      end
      if (free_discard) begin
        free_count_pending <= 1'b1;
        free_log_pending   <= 1'b1;
      end
      if (count_grant[3]) begin
        queue_count_pending <= 1'b0;
      end
      if (queue_log_take) begin
        queue_log_pending <= 1'b0;
      end
      if (queue_discard) begin
        queue_count_pending <= 1'b1;
        queue_log_pending   <= 1'b1;
        queue_drop_beam     <= tag_head_error ? '0 : tag_beam;
        queue_drop_known    <= !tag_head_error;
      end
      if (count_grant[8]) begin
        rebuild_count_pending <= 1'b0;
      end
      if (rebuild_log_take) begin
        rebuild_log_pending <= 1'b0;
      end
      if (pool_rebuild) begin
        rebuild_count_pending <= 1'b1;
        rebuild_log_pending   <= 1'b1;
        rebuilt_buffers       <= rebuild_buffers;
      end
    end
  end

  pmt_sync_fifo #(
      .WIDTH($bits(log_event_t)),
      .DEPTH(4)
  ) u_log_fifo (
      .clk      (clk),
      .reset    (reset),
      .in_valid (log_in_valid),
      .in_ready (log_in_ready),
      .in_data  (log_in),
      .out_valid(log.valid),
      .out_ready(log.ready),
      .out_data (log.event_entry),
      .count    (log_fill)
  );

  // ---------------------------------------------------------------------------
  // Counter increments, one per cycle, by fixed priority
  // ---------------------------------------------------------------------------
  always_comb begin
    logic [COUNT_SOURCES-1:0] request;
    request = {
      rebuild_count_pending,
      flagged_valid,
      lost_pending,
      resync_pending,
      decide_pending,
      queue_count_pending,
      free_count_pending,
      log_drop_pending,
      free_error_pending
    };
    count_grant = request & ~(request - 1'b1);
  end

  assign flagged_taken = count_grant[7];

  always_ff @(posedge clk) begin
    if (reset) begin
      free_error_pending     <= 1'b0;
      log_drop_pending       <= 1'b0;
      log_drop_pending_beam  <= '0;
      decide_pending         <= 1'b0;
      decide_pending_counter <= '0;
      decide_pending_beam    <= '0;
      resync_pending         <= 1'b0;
      resync_pending_beam    <= '0;
      lost_pending           <= 1'b0;
      lost_pending_beam      <= '0;
      count.valid            <= 1'b0;
      count.counter          <= '0;
      count.beam             <= '0;
    end else begin
      count.valid <= |count_grant;
      case (1'b1)
        count_grant[0]: begin
          count.counter <= COUNT_FREE_ERROR;
          count.beam    <= '0;
        end
        count_grant[1]: begin
          count.counter <= COUNT_LOG_DROPPED;
          count.beam    <= log_drop_pending_beam;
        end
        count_grant[2]: begin
          count.counter <= COUNT_QUARANTINE;
          count.beam    <= '0;
        end
        count_grant[3]: begin
          count.counter <= COUNT_QUARANTINE;
          count.beam    <= queue_drop_beam;
        end
        count_grant[4]: begin
          count.counter <= decide_pending_counter;
          count.beam    <= decide_pending_beam;
        end
        count_grant[5]: begin
          count.counter <= COUNT_STREAM_RESYNC;
          count.beam    <= resync_pending_beam;
        end
        count_grant[6]: begin
          count.counter <= COUNT_BEAM_LOST;
          count.beam    <= lost_pending_beam;
        end
        count_grant[7]: begin
          count.counter <= COUNT_SLOT_FLAGGED;
          count.beam    <= flagged_beam;
        end
        count_grant[8]: begin
          count.counter <= COUNT_POOL_REBUILD;
          count.beam    <= '0;
        end
        default: begin
        end
      endcase

      free_error_pending <= free_reject;
      if (count_grant[1]) begin
        log_drop_pending <= 1'b0;
      end
      if (log_drop) begin
        log_drop_pending      <= 1'b1;
        log_drop_pending_beam <= log_drop_beam;
      end
      if (count_grant[4]) begin
        decide_pending <= 1'b0;
      end
      if (decide_valid) begin
        decide_pending         <= 1'b1;
        decide_pending_counter <= decide_counter;
        decide_pending_beam    <= decide_beam;
      end
      if (count_grant[5]) begin
        resync_pending <= 1'b0;
      end
      if (resync_fire) begin
        resync_pending      <= 1'b1;
        resync_pending_beam <= decide_beam;
      end
      if (count_grant[6]) begin
        lost_pending <= 1'b0;
      end
      if (lost_ready) begin
        lost_pending      <= 1'b1;
        lost_pending_beam <= lost_beam;
      end
    end
  end

endmodule
