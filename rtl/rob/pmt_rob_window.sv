// =============================================================================
// pmt_rob_window.sv : time base, windows and packet decisions
// =============================================================================

module pmt_rob_window
  import pmt_pkg::*;
  import pmt_rob_pkg::*;
#(
    localparam int WORD_W = $clog2(NUM_CHANNELS / 8),
    localparam int POOL_ADDR_W = $clog2(POOL_BUFFERS * (NUM_CHANNELS / 8))
) (
    input  logic                                clk,
    input  logic                                reset,
    input  cfg_reorder_t                        cfg_reorder,
    // Packets
    input  logic                                pkt_start,
    input  beam_t                               pkt_beam,
    input  channel_block_t                      pkt_block,
    input  seq_t                                pkt_seq,
    input  logic                                pkt_word_valid,
    input  logic           [    MAC_DATA_W-1:0] pkt_word,
    input  logic                                pkt_done,
    input  logic                                pkt_good,
    // Buffers
    input  logic                                candidate_valid,
    input  buffer_t                             candidate,
    input  logic           [        BUFFER_W:0] pool_cleared,
    output logic                                buffer_taken,
    output logic                                drop_release,
    output buffer_t                             drop_buffer,
    output logic                                pool_write_enable,
    output logic           [   POOL_ADDR_W-1:0] pool_write_address,
    output logic           [              63:0] pool_write_data,
    // Data queue
    output logic                                queue_push,
    output beam_t                               queue_beam,
    output seq_t                                queue_seq,
    output buffer_t                             queue_buffer,
    output logic           [CHANNEL_BLOCKS-1:0] queue_present,
    output logic                                queue_epoch,
    // Emitter
    output logic                                synced,
    output seq_t                                walk_seq          [NUM_BEAMS],
    output logic                                walk_jump         [NUM_BEAMS],
    output seq_t                                head_seq          [NUM_BEAMS],
    input  logic                                emit_jumping,
    input  logic           [     NUM_BEAMS-1:0] rejoin_blocked,
    output logic                                resync_fire,
    output logic                                resync_first,
    output seq_t                                resync_start,
    output logic                                rejoin_fire,
    output beam_t                               rejoin_beam,
    output seq_t                                rejoin_seq,
    // Events
    output logic                                decide_valid,
    output logic           [  COUNTER_ID_W-1:0] decide_counter,
    output beam_t                               decide_beam,
    output logic                                decide_log_valid,
    output logic           [               7:0] decide_log_code,
    output logic           [              31:0] decide_log_info,
    output logic                                lost_valid,
    output beam_t                               lost_beam,
    output seq_t                                lost_head,
    input  logic                                lost_ready,
    // Status
    output logic           [     NUM_BEAMS-1:0] beam_lost,
    output logic           [     NUM_BEAMS-1:0] beam_ahead
);

  localparam int WINDOW = ROB_WINDOW;
  localparam int SLOT_W = $clog2(ROB_WINDOW);

  typedef logic [CHANNEL_BLOCKS-1:0] present_t;
  typedef enum logic [1:0] {
    MODE_LIVE,
    MODE_LOST,
    MODE_REJOIN
  } mode_t;
  typedef enum logic [1:0] {
    TARGET_NONE,
    TARGET_SHARED,
    TARGET_PENDING
  } target_t;

  // ---------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------
  seq_t                           head              [NUM_BEAMS];
  seq_t                           walk              [NUM_BEAMS];
  logic                           jump              [NUM_BEAMS];
  mode_t                          mode              [NUM_BEAMS];
  seq_t                           rejoin_at         [NUM_BEAMS];
  logic           [    SEQ_W-1:0] last_accept       [NUM_BEAMS];
  logic                           recent            [NUM_BEAMS];
  logic                           fresh             [NUM_BEAMS];
  logic                           epoch_parity      [NUM_BEAMS];
  logic                           ahead_logged      [NUM_BEAMS];
  logic                           has_buffer        [NUM_BEAMS] [WINDOW];
  buffer_t                        buffer            [NUM_BEAMS] [WINDOW];
  present_t                       present           [NUM_BEAMS] [WINDOW];
  logic           [    SEQ_W-1:0] now;

  // Packet in flight
  logic                           lookup;
  logic                           finish;
  logic                           good_packet;
  logic                           in_packet;
  beam_t                          packet_beam;
  channel_block_t                 packet_block;
  seq_t                           packet_seq;
  logic           [          5:0] packet_words;
  target_t                        target;
  buffer_t                        target_buffer;
  logic                           target_enable;
  logic                           word_valid_q;
  logic           [   WORD_W-1:0] word_index_q;
  logic           [         63:0] word_q;

  // Pending placement of a packet buffer
  logic                           place_valid;
  beam_t                          place_beam;
  seq_t                           place_seq;
  buffer_t                        place_buffer;
  present_t                       place_present;

  // Complete-head scan, asked for by a write or a placement, else in turn
  logic                           scan_ask;
  beam_t                          scan_ask_beam;
  logic                           scan_advance;
  beam_t                          scan_advance_beam;
  seq_t                           scan_advance_head;

  // Timeout scan
  beam_t                          timeout_beam;

  // ---------------------------------------------------------------------------
  // Time base
  // ---------------------------------------------------------------------------
  seq_t                           time_base;
  logic                           is_outside;
  logic                           advance;
  seq_t                           base_target;
  logic                           base_settled;
  logic                           walk_busy;
  seq_t                           resync_target;

  // Rejoining beams with an accepted packet within the timeout
  logic           [NUM_BEAMS-1:0] beam_returning;
  logic                           late_now;

  pmt_rob_base u_base (
      .clk             (clk),
      .reset           (reset),
      .cfg_max_jump    (cfg_reorder.max_jump),
      .cfg_resync_beams(cfg_reorder.resync_beams),
      .lookup          (lookup),
      .packet_beam     (packet_beam),
      .packet_seq      (packet_seq),
      .packet_late     (late_now),
      .finish          (finish),
      .good_packet     (good_packet),
      .head            (head),
      .beam_lost       (beam_lost),
      .beam_returning  (beam_returning),
      .walk_busy       (walk_busy),
      .emit_jumping    (emit_jumping),
      .synced          (synced),
      .time_base       (time_base),
      .is_outside      (is_outside),
      .advance         (advance),
      .base_target     (base_target),
      .resync_fire     (resync_fire),
      .resync_target   (resync_target),
      .settled         (base_settled),
      .beam_ahead      (beam_ahead)
  );

  // ---------------------------------------------------------------------------
  // Slot views
  // ---------------------------------------------------------------------------
  // The table entry of sequence s belongs to s once the walk is within a window of it.
  function automatic logic physical(input beam_t b, input seq_t s);
    logic signed [SEQ_W-1:0] distance;
    distance = sdiff(s, walk[b]);
    return !jump[b] && distance >= 0 && distance < WINDOW;
  endfunction

  logic                  view_has;
  buffer_t               view_buffer;
  present_t              view_present;
  logic                  view_placed;
  logic     [SLOT_W-1:0] packet_slot;

  assign packet_slot = packet_seq[SLOT_W-1:0];

  always_comb begin
    view_placed  = place_valid && place_beam == packet_beam && place_seq == packet_seq;
    view_has     = 1'b0;
    view_buffer  = '0;
    view_present = '0;
    if (view_placed) begin
      view_has     = 1'b1;
      view_buffer  = place_buffer;
      view_present = place_present;
    end else if (physical(packet_beam, packet_seq) && has_buffer[packet_beam][packet_slot]) begin
      view_has     = 1'b1;
      view_buffer  = buffer[packet_beam][packet_slot];
      view_present = present[packet_beam][packet_slot];
    end
  end

  // ---------------------------------------------------------------------------
  // Header lookup and buffer choice
  // ---------------------------------------------------------------------------
  logic take_buffer;
  logic buffer_available;

  // Buffers are cleared in ascending order, so an uncleared lowest free buffer
  // means that no free buffer is cleared yet
  assign late_now = synced && sdiff(packet_seq, head[packet_beam]) < 0;
  assign buffer_available = candidate_valid && (BUFFER_W + 1)'(candidate) < pool_cleared;
  assign take_buffer = lookup && !late_now && !view_has && buffer_available;
  assign buffer_taken = take_buffer;

  // ---------------------------------------------------------------------------
  // Walk: one entry per cycle, the beam of a pending placement first
  // ---------------------------------------------------------------------------
  beam_t              walk_beam;
  logic               walk_vacate;
  logic  [SLOT_W-1:0] walk_slot;

  pmt_rob_walk u_walk (
      .clk          (clk),
      .reset        (reset),
      .head         (head),
      .has_buffer   (has_buffer),
      .place_valid  (place_valid),
      .place_beam   (place_beam),
      .synced       (synced),
      .resync_fire  (resync_fire),
      .resync_target(resync_target),
      .walk         (walk),
      .jump         (jump),
      .walk_busy    (walk_busy),
      .walk_beam    (walk_beam),
      .walk_slot    (walk_slot),
      .walk_vacate  (walk_vacate)
  );

  // Each beam's walk entry is selected ahead of the walk arbiter
  logic     walk_entry_has    [NUM_BEAMS];
  buffer_t  walk_entry_buffer [NUM_BEAMS];
  present_t walk_entry_present[NUM_BEAMS];

  always_comb begin
    for (int c = 0; c < NUM_BEAMS; c++) begin
      walk_entry_has[c]     = has_buffer[c][walk[c][SLOT_W-1:0]];
      walk_entry_buffer[c]  = buffer[c][walk[c][SLOT_W-1:0]];
      walk_entry_present[c] = present[c][walk[c][SLOT_W-1:0]];
    end
  end

  assign queue_push    = walk_vacate && walk_entry_has[walk_beam];
  assign queue_beam    = walk_beam;
  assign queue_seq     = walk[walk_beam];
  assign queue_buffer  = walk_entry_buffer[walk_beam];
  assign queue_present = walk_entry_present[walk_beam];

  // A backward resynchronization can reuse sequence numbers of the old
  // window, so every entry carries the parity of its epoch. While the walk
  // still empties the old window, its entries are of the old epoch.
  assign queue_epoch   = epoch_parity[walk_beam] ^ jump[walk_beam];

  // ---------------------------------------------------------------------------
  // Pending placement
  // ---------------------------------------------------------------------------
  logic              place_now;
  logic [SLOT_W-1:0] place_slot;

  assign place_slot = place_seq[SLOT_W-1:0];
  assign place_now = place_valid && physical(
      place_beam, place_seq
  ) && !(walk_vacate && walk_beam == place_beam && walk_slot == place_slot);

  // ---------------------------------------------------------------------------
  // Decision at end of frame
  // ---------------------------------------------------------------------------
  logic    decided_ahead;
  logic    decided_late;
  logic    decided_rejoin_start;
  logic    decided_rejoin_drop;
  logic    decided_slide;
  logic    decided_accept;
  decide_t decided;
  seq_t    rejoin_target;

  assign finish       = pkt_done && in_packet;
  assign good_packet  = pkt_good && packet_words == 6'(unsigned'(PACKET_WORDS));
  assign decide_valid = finish;
  assign decide_beam  = packet_beam;

  pmt_rob_decide u_decide (
      .finish              (finish),
      .good_packet         (good_packet),
      .packet_seq          (packet_seq),
      .is_outside          (is_outside),
      .base_after          (advance ? base_target : time_base),
      .head                (head[packet_beam]),
      .lost                (mode[packet_beam] == MODE_LOST),
      .rejoin_blocked      (rejoin_blocked[packet_beam]),
      .rejoining           (mode[packet_beam] == MODE_REJOIN),
      .rejoin_at           (rejoin_at[packet_beam]),
      .duplicate           (view_has && view_present[packet_block]),
      .target_shared       (target == TARGET_SHARED),
      .target_pending      (target == TARGET_PENDING),
      .ahead_logged        (ahead_logged[packet_beam]),
      .resync_fire         (resync_fire),
      .resync_target       (resync_target),
      .decided             (decided),
      .decided_ahead       (decided_ahead),
      .decided_late        (decided_late),
      .decided_accept      (decided_accept),
      .decided_slide       (decided_slide),
      .decided_rejoin_start(decided_rejoin_start),
      .decided_rejoin_drop (decided_rejoin_drop),
      .rejoin_target       (rejoin_target),
      .decide_counter      (decide_counter),
      .decide_log_valid    (decide_log_valid),
      .decide_log_code     (decide_log_code),
      .decide_log_info     (decide_log_info)
  );

  assign resync_first = !synced;
  assign resync_start = resync_target;
  assign rejoin_fire  = finish && good_packet && decided_rejoin_start;
  assign rejoin_beam  = packet_beam;
  assign rejoin_seq   = rejoin_target;

  // ---------------------------------------------------------------------------
  // Complete-head scan of one beam
  // ---------------------------------------------------------------------------
  logic place_scanned;

  assign place_scanned = finish && decided == DECIDE_PLACE && physical(packet_beam, packet_seq);
  assign scan_ask = place_now || (finish && decided == DECIDE_SHARED) || place_scanned;
  assign scan_ask_beam = (finish && decided == DECIDE_SHARED) || place_scanned ? packet_beam
      : place_beam;

  pmt_rob_scan u_scan (
      .clk         (clk),
      .reset       (reset),
      .synced      (synced),
      .time_base   (time_base),
      .head        (head),
      .walk        (walk),
      .jump        (jump),
      .has_buffer  (has_buffer),
      .present     (present),
      .request     (scan_ask),
      .request_beam(scan_ask_beam),
      .advance     (scan_advance),
      .advance_beam(scan_advance_beam),
      .advance_head(scan_advance_head)
  );

  // ---------------------------------------------------------------------------
  // Timeout scan, one beam per cycle
  // ---------------------------------------------------------------------------
  logic timeout_elapsed;
  logic timeout_hit;

  assign timeout_elapsed = synced && cfg_reorder.beam_timeout != '0
      && (now - last_accept[timeout_beam]) >= cfg_reorder.beam_timeout;
  assign timeout_hit = timeout_elapsed && mode[timeout_beam] == MODE_LIVE;
  assign lost_valid = timeout_hit;
  assign lost_beam = timeout_beam;
  assign lost_head = head[timeout_beam];

  // ---------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (reset) begin
      now           <= '0;
      lookup        <= 1'b0;
      in_packet     <= 1'b0;
      packet_beam   <= '0;
      packet_block  <= '0;
      packet_seq    <= '0;
      packet_words  <= '0;
      target        <= TARGET_NONE;
      target_buffer <= '0;
      target_enable <= 1'b0;
      word_valid_q  <= 1'b0;
      word_index_q  <= '0;
      word_q        <= '0;
      place_valid   <= 1'b0;
      place_beam    <= '0;
      place_seq     <= '0;
      place_buffer  <= '0;
      place_present <= '0;
      timeout_beam  <= '0;
      for (int c = 0; c < NUM_BEAMS; c++) begin
        head[c]         <= '0;
        mode[c]         <= MODE_LIVE;
        rejoin_at[c]    <= '0;
        last_accept[c]  <= '0;
        recent[c]       <= 1'b1;
        fresh[c]        <= 1'b0;
        epoch_parity[c] <= 1'b0;
        ahead_logged[c] <= 1'b0;
        for (int s = 0; s < WINDOW; s++) begin
          has_buffer[c][s] <= 1'b0;
          buffer[c][s]     <= '0;
          present[c][s]    <= '0;
        end
      end
    end else begin
      now <= now + 1'b1;

      // Header
      if (pkt_start) begin
        lookup        <= 1'b1;
        in_packet     <= 1'b1;
        packet_beam   <= pkt_beam;
        packet_block  <= pkt_block;
        packet_seq    <= pkt_seq;
        packet_words  <= '0;
        target        <= TARGET_NONE;
        target_enable <= 1'b0;
      end else begin
        lookup <= 1'b0;
      end

      if (lookup) begin
        target_enable <= 1'b1;
        if (late_now || (view_has && view_present[packet_block])) begin
          target <= TARGET_NONE;
        end else if (view_has) begin
          target        <= TARGET_SHARED;
          target_buffer <= view_buffer;
        end else if (buffer_available) begin
          target        <= TARGET_PENDING;
          target_buffer <= candidate;
        end else begin
          target <= TARGET_NONE;
        end
      end

      // Payload, written one cycle after it arrives
      if (pkt_word_valid && in_packet && !pkt_start) begin
        packet_words <= packet_words + 1'b1;
      end
      word_valid_q <= pkt_word_valid && in_packet && packet_words < 6'(unsigned'(PACKET_WORDS));
      word_index_q <= WORD_W'(packet_block) * WORD_W'(unsigned'(PACKET_WORDS)) + WORD_W'(packet_words);
      word_q <= pkt_word;

      // Time base follows every beam head
      for (int c = 0; c < NUM_BEAMS; c++) begin
        if (synced && sdiff(time_base, head[c]) >= WINDOW) begin
          head[c]  <= time_base - seq_t'(WINDOW - 1);
          fresh[c] <= 1'b0;
        end
        if (mode[c] == MODE_REJOIN && sdiff(head[c], rejoin_at[c]) > 0) begin
          mode[c] <= MODE_LIVE;
        end
      end

      // Complete slots at the head leave the window
      if (scan_advance) begin
        head[scan_advance_beam]  <= scan_advance_head;
        fresh[scan_advance_beam] <= 1'b0;
      end

      // Walk
      if (walk_vacate) begin
        has_buffer[walk_beam][walk_slot] <= 1'b0;
        present[walk_beam][walk_slot]    <= '0;
        if (in_packet && target == TARGET_SHARED && queue_push && target_buffer == queue_buffer) begin
          target_enable <= 1'b0;
        end
      end

      // Pending placement
      if (place_now) begin
        has_buffer[place_beam][place_slot] <= 1'b1;
        buffer[place_beam][place_slot] <= place_buffer;
        present[place_beam][place_slot]    <= place_present
            | ((finish && decided == DECIDE_SHARED && view_placed) ? present_t'(1) << packet_block : '0);
        place_valid <= 1'b0;
      end

      // Timeout; a rejoining beam only stops returning
      if (timeout_elapsed && mode[timeout_beam] == MODE_REJOIN) begin
        recent[timeout_beam] <= 1'b0;
      end
      if (timeout_hit) begin
        if (lost_ready) begin
          mode[timeout_beam] <= MODE_LOST;
          timeout_beam       <= (timeout_beam == beam_t'(NUM_BEAMS - 1)) ? '0 : timeout_beam + 1'b1;
        end
      end else begin
        timeout_beam <= (timeout_beam == beam_t'(NUM_BEAMS - 1)) ? '0 : timeout_beam + 1'b1;
      end

      // End of frame
      if (finish) begin
        in_packet     <= 1'b0;
        target_enable <= 1'b0;

        if (decided_ahead) begin
          ahead_logged[packet_beam] <= 1'b1;
        end

        // The resynchronization put the rest of its block behind the window,
        // so those late packets still show the beam alive
        if (decided_accept || (decided_late && fresh[packet_beam])) begin
          last_accept[packet_beam] <= now;
          recent[packet_beam]      <= 1'b1;
        end

        if (decided_accept) begin
          if (decided_slide) begin
            head[packet_beam]  <= packet_seq - seq_t'(WINDOW - 1);
            fresh[packet_beam] <= 1'b0;
          end
          if (decided_rejoin_start) begin
            mode[packet_beam]      <= decided_rejoin_drop ? MODE_REJOIN : MODE_LIVE;
            rejoin_at[packet_beam] <= rejoin_target;
          end else if (mode[packet_beam] == MODE_REJOIN && !decided_rejoin_drop) begin
            mode[packet_beam] <= MODE_LIVE;
          end
        end

        if (decided == DECIDE_SHARED) begin
          ahead_logged[packet_beam] <= 1'b0;
          if (view_placed && !place_now) begin
            place_present[packet_block] <= 1'b1;
          end else if (!view_placed) begin
            present[packet_beam][packet_slot][packet_block] <= 1'b1;
          end
        end

        if (decided == DECIDE_PLACE) begin
          ahead_logged[packet_beam] <= 1'b0;
          if (physical(packet_beam, packet_seq)) begin
            has_buffer[packet_beam][packet_slot] <= 1'b1;
            buffer[packet_beam][packet_slot]     <= target_buffer;
            present[packet_beam][packet_slot]    <= present_t'(1) << packet_block;
          end else begin
            place_valid   <= 1'b1;
            place_beam    <= packet_beam;
            place_seq     <= packet_seq;
            place_buffer  <= target_buffer;
            place_present <= present_t'(1) << packet_block;
          end
        end

        // Stream resynchronization
        if (resync_fire) begin
          for (int c = 0; c < NUM_BEAMS; c++) begin
            head[c]         <= resync_target;
            mode[c]         <= MODE_LIVE;
            last_accept[c]  <= now;
            recent[c]       <= 1'b1;
            fresh[c]        <= 1'b1;
            epoch_parity[c] <= epoch_parity[c] ^ synced;
            ahead_logged[c] <= 1'b0;
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Beam status
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (reset) begin
      beam_lost      <= '0;
      beam_returning <= '0;
    end else begin
      for (int c = 0; c < NUM_BEAMS; c++) begin
        beam_lost[c]      <= mode[c] != MODE_LIVE;
        beam_returning[c] <= mode[c] == MODE_REJOIN && recent[c];
      end
    end
  end

  // A buffer taken for a packet that is not placed goes back at its end
  assign drop_release = finish && target == TARGET_PENDING && decided != DECIDE_PLACE;
  assign drop_buffer  = target_buffer;

  // ---------------------------------------------------------------------------
  // Pool writes
  // ---------------------------------------------------------------------------
  assign pool_write_enable  = word_valid_q && target != TARGET_NONE && target_enable;
  assign pool_write_address = {target_buffer, word_index_q};
  assign pool_write_data    = word_q;

  // ---------------------------------------------------------------------------
  // Emitter view
  // ---------------------------------------------------------------------------
  always_comb begin
    for (int c = 0; c < NUM_BEAMS; c++) begin
      walk_seq[c]  = walk[c];
      walk_jump[c] = jump[c];
      head_seq[c]  = head[c];
    end
  end

endmodule
