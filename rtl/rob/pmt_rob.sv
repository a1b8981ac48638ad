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
  localparam int QUEUE_W = BEAM_W + SEQ_W + BUFFER_W + CHANNEL_BLOCKS + 1;
  localparam int COUNT_W = $clog2(POOL_BUFFERS + 1);


  // ---------------------------------------------------------------------------
  // Window and decisions
  // ---------------------------------------------------------------------------
  // The settings are registered here, so their port arrives with a whole
  // period. The copy is loaded in every cycle, reset included.
  cfg_reorder_t settings;

  always_ff @(posedge clk) begin
    settings <= cfg_reorder;
  end

  logic                         candidate_valid;
  buffer_t                      candidate;
  logic    [        BUFFER_W:0] pool_cleared;
  logic                         buffer_taken;
  logic                         drop_release;
  buffer_t                      drop_buffer;
  logic                         pool_write_enable;
  logic    [   POOL_ADDR_W-1:0] pool_write_address;
  logic    [              63:0] pool_write_data;
  logic                         queue_push;
  beam_t                        queue_push_beam;
  seq_t                         queue_push_seq;
  buffer_t                      queue_push_buffer;
  logic    [CHANNEL_BLOCKS-1:0] queue_push_present;
  logic                         queue_push_epoch;
  logic                         synced;
  seq_t                         walk_seq           [NUM_BEAMS];
  logic                         walk_jump          [NUM_BEAMS];
  seq_t                         head_seq           [NUM_BEAMS];
  logic                         emit_jumping;
  logic    [     NUM_BEAMS-1:0] rejoin_blocked;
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
      .cfg_reorder       (settings),
      .pkt_start         (pkt.start),
      .pkt_beam          (pkt.beam),
      .pkt_block         (pkt.channel_block),
      .pkt_seq           (pkt.seq),
      .pkt_word_valid    (pkt.word_valid),
      .pkt_word          (pkt.word),
      .pkt_done          (pkt.done),
      .pkt_good          (pkt.good),
      .candidate_valid   (candidate_valid),
      .candidate         (candidate),
      .pool_cleared      (pool_cleared),
      .buffer_taken      (buffer_taken),
      .drop_release      (drop_release),
      .drop_buffer       (drop_buffer),
      .pool_write_enable (pool_write_enable),
      .pool_write_address(pool_write_address),
      .pool_write_data   (pool_write_data),
      .queue_push        (queue_push),
      .queue_beam        (queue_push_beam),
      .queue_seq         (queue_push_seq),
      .queue_buffer      (queue_push_buffer),
      .queue_present     (queue_push_present),
      .queue_epoch       (queue_push_epoch),
      .synced            (synced),
      .walk_seq          (walk_seq),
      .walk_jump         (walk_jump),
      .head_seq          (head_seq),
      .emit_jumping      (emit_jumping),
      .rejoin_blocked    (rejoin_blocked),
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
  buffer_t                      tag_buffer;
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
  logic                         queue_epoch;
  logic                         flagged_valid;
  beam_t                        flagged_beam;
  logic                         flagged_taken;
  logic                         entry_lost;
  logic                         noted_leave;
  logic                         repair;
  logic    [       COUNT_W-1:0] repair_buffers;
  logic    [               2:0] scrub_corrected;
  logic    [               2:0] scrub_uncorrectable;

  assign {queue_beam, queue_seq, queue_buffer, queue_present, queue_epoch} = queue_head;

  // Both queue RAMs sit on register-file macros at every size, because in
  // flops the two arrays would take over a third of the unit's cells
  pmt_rob_fifo #(
      .WIDTH         (QUEUE_W),
      .DEPTH         (POOL_BUFFERS),
      .MACRO_MIN_BITS(0)
  ) u_queue (
      .clk(clk),
      .reset(reset),
      .push(queue_push),
      .push_data({
        queue_push_beam, queue_push_seq, queue_push_buffer, queue_push_present, queue_push_epoch
      }),
      .pop(queue_pop),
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

  // A second copy of each entry's beam and buffer, so that an entry lost to a
  // double-bit error still names both
  pmt_rob_fifo #(
      .WIDTH         (BEAM_W + BUFFER_W),
      .DEPTH         (POOL_BUFFERS),
      .MACRO_MIN_BITS(0)
  ) u_queue_tag (
      .clk                (clk),
      .reset              (reset),
      .push               (queue_push),
      .push_data          ({queue_push_beam, queue_push_buffer}),
      .pop                (queue_pop),
      .head_valid         (tag_valid),
      .head_data          ({tag_beam, tag_buffer}),
      .head_error         (tag_head_error),
      // Pushed and popped with the queue, so its count is queue_count
      /* verilator lint_off PINCONNECTEMPTY */
      .count              (),
      /* verilator lint_on PINCONNECTEMPTY */
      .corrected          (tag_corrected),
      .error              (tag_error),
      .scrub_tick         (scrub.tick),
      .scrub_corrected    (scrub_corrected[2]),
      .scrub_uncorrectable(scrub_uncorrectable[2])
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
      .rejoin_blocked  (rejoin_blocked),
      .queue_push      (queue_push),
      .queue_push_beam (queue_push_beam),
      .queue_valid     (queue_valid),
      .queue_beam      (queue_beam),
      .queue_seq       (queue_seq),
      .queue_buffer    (queue_buffer),
      .queue_present   (queue_present),
      .queue_epoch     (queue_epoch),
      .queue_error     (queue_head_error),
      .queue_tag_beam  (tag_beam),
      .queue_tag_error (tag_head_error),
      .discard_ready   (discard_ready),
      .queue_pop       (queue_pop),
      .queue_discard   (queue_discard),
      .entry_lost      (entry_lost),
      .noted_leave     (noted_leave),
      .repair          (repair),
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
  // Buffer ownership
  // ---------------------------------------------------------------------------
  logic free_accept;
  logic free_reject;

  pmt_rob_owner u_owner (
      .clk              (clk),
      .reset            (reset),
      .candidate_valid  (candidate_valid),
      .candidate        (candidate),
      .take             (buffer_taken),
      .drop_release     (drop_release),
      .drop_buffer      (drop_buffer),
      .queue_push       (queue_push),
      .queue_push_buffer(queue_push_buffer),
      .queue_pop        (queue_pop),
      .queue_discard    (queue_discard),
      .queue_head_error (queue_head_error),
      .queue_head_buffer(queue_buffer),
      .tag_head_error   (tag_head_error),
      .tag_head_buffer  (tag_buffer),
      .queue_count      (queue_count),
      .token_taken      (slot.valid && slot.ready && slot.token.has_buffer),
      .token_buffer     (slot.token.buffer),
      .free_valid       (slot.free_valid),
      .free_buffer      (slot.free_buffer),
      .free_accept      (free_accept),
      .free_reject      (free_reject),
      .entry_lost       (entry_lost),
      .noted_leave      (noted_leave),
      .repair           (repair),
      .repair_buffers   (repair_buffers)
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
      .scrub_corrected    (scrub_corrected[1]),
      .scrub_uncorrectable(scrub_uncorrectable[1])
  );

  // Reports of the three RAMs leave one per cycle, so each one counts
  logic [5:0] ecc_fixes;
  logic [5:0] ecc_losses;

  assign ecc_fixes  = {scrub_corrected, queue_corrected, pool_corrected, tag_corrected};
  assign ecc_losses = {scrub_uncorrectable, queue_error, tag_error, 1'b0};

  pmt_scrub_report #(
      .SOURCES(6)
  ) u_scrub_report (
      .clk             (clk),
      .reset           (reset),
      .corrected_in    (ecc_fixes),
      .uncorrectable_in(ecc_losses),
      .corrected       (scrub.corrected),
      .uncorrectable   (scrub.uncorrectable)
  );

  // ---------------------------------------------------------------------------
  // Counters and log
  // ---------------------------------------------------------------------------
  pmt_rob_events u_events (
      .clk             (clk),
      .reset           (reset),
      .free_reject     (free_reject),
      .free_buffer     (slot.free_buffer),
      .queue_discard   (queue_discard),
      .tag_head_error  (tag_head_error),
      .tag_beam        (tag_beam),
      .discard_ready   (discard_ready),
      .repair          (repair),
      .repair_buffers  (repair_buffers),
      .decide_valid    (decide_valid),
      .decide_counter  (decide_counter),
      .decide_beam     (decide_beam),
      .decide_log_valid(decide_log_valid),
      .decide_log_code (decide_log_code),
      .decide_log_info (decide_log_info),
      .resync_fire     (resync_fire),
      .lost_valid      (lost_valid),
      .lost_beam       (lost_beam),
      .lost_head       (lost_head),
      .lost_ready      (lost_ready),
      .flagged_valid   (flagged_valid),
      .flagged_beam    (flagged_beam),
      .flagged_taken   (flagged_taken),
      .count           (count),
      .log             (log)
  );

endmodule
