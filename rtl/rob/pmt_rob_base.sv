// =============================================================================
// pmt_rob_base.sv : time base, quorum and resynchronization
// =============================================================================

module pmt_rob_base
  import pmt_pkg::*;
  import pmt_rob_pkg::*;
#(
    localparam int NUM_COUNT_W = $clog2(NUM_BEAMS + 1)
) (
    input  logic                  clk,
    input  logic                  reset,
    input  logic  [         15:0] cfg_max_jump,
    input  logic  [          3:0] cfg_resync_beams,
    // Packet
    input  logic                  lookup,
    input  beam_t                 packet_beam,
    input  seq_t                  packet_seq,
    input  logic                  packet_late,
    input  logic                  finish,
    input  logic                  good_packet,
    // Window
    input  seq_t                  head            [NUM_BEAMS],
    input  logic  [NUM_BEAMS-1:0] beam_lost,
    input  logic  [NUM_BEAMS-1:0] beam_returning,
    input  logic                  walk_busy,
    input  logic                  emit_jumping,
    // Time base
    output logic                  synced,
    output seq_t                  time_base,
    output logic                  is_outside,
    output logic                  advance,
    output seq_t                  base_target,
    output logic                  resync_fire,
    output seq_t                  resync_target,
    output logic                  settled,
    output logic  [NUM_BEAMS-1:0] beam_ahead
);

  localparam int WINDOW = ROB_WINDOW;
  localparam int LEVELS = (NUM_BEAMS > 1) ? $clog2(NUM_BEAMS) : 1;
  localparam int LEAVES = 1 << LEVELS;
  localparam int OFFSET_W = 17;
  localparam int DISTANCE_W = $clog2(WINDOW + 2);
  localparam int SETTLE = LEVELS + DISTANCE_W + 1;
  localparam int SETTLE_W = $clog2(SETTLE + 1);

  localparam logic [DISTANCE_W-1:0] FAR = DISTANCE_W'(WINDOW + 1);
  localparam logic signed [OFFSET_W-1:0] NO_OFFSET = {1'b1, {(OFFSET_W - 1) {1'b0}}};

  // ---------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------
  seq_t                          reach        [NUM_BEAMS];
  logic                          outside_valid[NUM_BEAMS];
  seq_t                          outside_seq  [NUM_BEAMS];

  logic signed [      SEQ_W-1:0] max_jump;
  logic        [NUM_COUNT_W-1:0] quorum;
  logic        [  NUM_BEAMS-1:0] members;
  logic        [  NUM_BEAMS-1:0] counting;
  logic        [  NUM_BEAMS-1:0] carrying;
  logic                          outvoter;
  logic        [  NUM_BEAMS-1:0] voters;
  logic                          outage;

  assign max_jump = signed'({16'd0, cfg_max_jump});
  assign quorum = (cfg_resync_beams == 4'd0) ? NUM_COUNT_W'(1)
      : (int'(cfg_resync_beams) > NUM_BEAMS) ? NUM_COUNT_W'(NUM_BEAMS)
      : NUM_COUNT_W'(cfg_resync_beams);
  // L counts the live beams, or the returning beams while every beam is lost;
  // with none of either, every beam counts
  assign members = (&beam_lost) ? beam_returning : ~beam_lost;
  assign counting = (members == '0) ? '1 : members;

  // After an outage of every beam, the lost beams that are not returning can
  // outvote the beams that carry the time base. Whether they are few enough
  // for that is known once the tree has counted them.
  assign carrying = ~beam_lost | beam_returning;
  assign outvoter = !carrying[packet_beam];
  assign voters = outvoter ? ~carrying : counting;

  // ---------------------------------------------------------------------------
  // Per-beam comparisons at the header lookup
  // ---------------------------------------------------------------------------
  logic        [  NUM_BEAMS-1:0] consistent;
  logic        [  NUM_BEAMS-1:0] beam_live;
  logic        [  NUM_BEAMS-1:0] beam_carrying;
  logic        [  NUM_BEAMS-1:0] beam_counting;
  logic                          packet_counts;
  logic                          packet_outvote;
  logic                          packet_outage;
  logic                          packet_behind;
  logic        [NUM_COUNT_W-1:0] configured;
  logic signed [   OFFSET_W-1:0] outside_offset  [NUM_BEAMS];
  logic        [ DISTANCE_W-1:0] distance        [NUM_BEAMS];
  logic signed [      SEQ_W-1:0] base_distance;
  logic signed [      SEQ_W-1:0] lookup_distance;
  logic                          jump_exceeded;

  // Radix selection of the Qe-th smallest distance
  logic        [  NUM_BEAMS-1:0] equal;
  logic        [NUM_COUNT_W-1:0] below;
  logic        [ DISTANCE_W-1:0] selected;
  logic        [   SETTLE_W-1:0] settle;

  // Distance of each beam behind the packet, FAR when it does not count
  logic        [ DISTANCE_W-1:0] lookup_gap      [NUM_BEAMS];

  always_comb begin
    for (int c = 0; c < NUM_BEAMS; c++) begin
      logic signed [SEQ_W-1:0] behind;
      behind = sdiff(packet_seq, reach[c]);
      if (!counting[c]) begin
        lookup_gap[c] = FAR;
      end else if (beam_t'(c) == packet_beam || behind <= 0) begin
        lookup_gap[c] = '0;
      end else if (behind > WINDOW) begin
        lookup_gap[c] = FAR;
      end else begin
        lookup_gap[c] = behind[DISTANCE_W-1:0];
      end
    end
  end

  // The jump limit is compared at the lookup, with the distance, to keep the
  // configuration register out of the end-of-frame decision
  assign lookup_distance = sdiff(packet_seq, time_base);

  always_ff @(posedge clk) begin
    if (reset) begin
      consistent     <= '0;
      beam_live      <= '0;
      beam_carrying  <= '0;
      beam_counting  <= '0;
      packet_counts  <= 1'b0;
      packet_outvote <= 1'b0;
      packet_outage  <= 1'b0;
      packet_behind  <= 1'b0;
      configured     <= '0;
      base_distance  <= '0;
      jump_exceeded  <= 1'b0;
      for (int c = 0; c < NUM_BEAMS; c++) begin
        outside_offset[c] <= NO_OFFSET;
      end
    end else if (lookup) begin
      beam_live      <= members;
      beam_carrying  <= carrying;
      beam_counting  <= counting;
      packet_counts  <= counting[packet_beam];
      packet_outvote <= outvoter;
      packet_outage  <= outage || (&beam_lost);
      packet_behind  <= packet_late;
      configured     <= quorum;
      base_distance  <= lookup_distance;
      jump_exceeded  <= lookup_distance > max_jump || lookup_distance < -max_jump;
      for (int c = 0; c < NUM_BEAMS; c++) begin
        logic signed [SEQ_W-1:0] offset;
        logic                    agrees;
        offset = sdiff(outside_seq[c], packet_seq);
        agrees = voters[c] && (beam_t'(c) == packet_beam
            || (outside_valid[c] && offset <= max_jump && offset >= -max_jump));
        consistent[c] <= agrees;
        outside_offset[c] <= !agrees ? NO_OFFSET
            : (beam_t'(c) == packet_beam) ? '0 : offset[OFFSET_W-1:0];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Reduction tree, one level per cycle
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [NUM_COUNT_W-1:0]     agreeing;
    logic [NUM_COUNT_W-1:0]     live;
    logic [NUM_COUNT_W-1:0]     carried;
    logic signed [OFFSET_W-1:0] newest;
  } node_t;

  function automatic logic [OFFSET_W-1:0] newer(input logic signed [OFFSET_W-1:0] a,
                                                input logic signed [OFFSET_W-1:0] b);
    return (a > b) ? a : b;
  endfunction

  for (genvar level = 0; level <= LEVELS; level++) begin : g_level
    localparam int NODES = LEAVES >> level;
    node_t node[NODES];

    if (level == 0) begin : g_leaves
      always_comb begin
        for (int i = 0; i < NODES; i++) begin
          node[i]        = '0;
          node[i].newest = NO_OFFSET;
          if (i < NUM_BEAMS) begin
            node[i].agreeing = NUM_COUNT_W'(consistent[i]);
            node[i].live     = NUM_COUNT_W'(beam_live[i]);
            node[i].carried  = NUM_COUNT_W'(beam_carrying[i]);
            node[i].newest   = outside_offset[i];
          end
        end
      end
    end else begin : g_nodes
      always_ff @(posedge clk) begin
        if (reset) begin
          for (int i = 0; i < NODES; i++) begin
            node[i] <= '0;
          end
        end else begin
          for (int i = 0; i < NODES; i++) begin
            node_t left;
            node_t right;
            left  = g_level[level-1].node[2*i];
            right = g_level[level-1].node[2*i+1];
            node[i].agreeing <= left.agreeing + right.agreeing;
            node[i].live     <= left.live + right.live;
            node[i].carried  <= left.carried + right.carried;
            node[i].newest   <= newer(left.newest, right.newest);
          end
        end
      end
    end
  end

  node_t total;

  assign total = g_level[LEVELS].node[0];

  // ---------------------------------------------------------------------------
  // Quorum in force
  // ---------------------------------------------------------------------------
  logic [NUM_COUNT_W-1:0] in_force;
  logic                   quorum_agreed;
  logic                   provisional;
  logic                   base_carried;

  always_comb begin
    in_force = (total.live < configured) ? total.live : configured;
    if (in_force == '0) begin
      in_force = NUM_COUNT_W'(1);
    end
  end

  // A provisional base of C carrying beams gives way to C + 1 others
  always_ff @(posedge clk) begin
    if (reset) begin
      quorum_agreed <= 1'b0;
      provisional   <= 1'b0;
      base_carried  <= 1'b0;
    end else begin
      base_carried <= total.carried >= configured;
      provisional <= packet_outage && total.carried < configured;
      quorum_agreed <= packet_outvote ? packet_outage && total.carried < configured
          && total.agreeing > total.carried : total.agreeing >= in_force;
    end
  end

  // ---------------------------------------------------------------------------
  // Qe-th smallest distance, one bit per cycle
  // ---------------------------------------------------------------------------
  // The steps wait for the live count of the tree, so they run while settle
  // counts from DISTANCE_W + 1 down to 2.
  logic                   selecting;
  logic [  NUM_BEAMS-1:0] top_bits;
  logic [NUM_COUNT_W-1:0] zeros;
  logic                   take_zero;

  assign selecting = settle >= SETTLE_W'(2) && settle <= SETTLE_W'(DISTANCE_W + 1);

  always_comb begin
    for (int c = 0; c < NUM_BEAMS; c++) begin
      top_bits[c] = distance[c][DISTANCE_W-1];
    end
    zeros     = NUM_COUNT_W'($countones(equal & ~top_bits));
    take_zero = below + zeros >= in_force;
  end

  always_ff @(posedge clk) begin
    if (reset) begin
      equal    <= '0;
      below    <= '0;
      selected <= FAR;
      settle   <= '0;
      for (int c = 0; c < NUM_BEAMS; c++) begin
        distance[c] <= FAR;
      end
    end else if (lookup) begin
      equal    <= '1;
      below    <= '0;
      selected <= '0;
      settle   <= SETTLE_W'(SETTLE);
      distance <= lookup_gap;
    end else begin
      if (settle != '0) begin
        settle <= settle - 1'b1;
      end
      if (selecting) begin
        selected <= {selected[DISTANCE_W-2:0], !take_zero};
        if (take_zero) begin
          equal <= equal & ~top_bits;
        end else begin
          equal <= equal & top_bits;
          below <= below + zeros;
        end
        for (int c = 0; c < NUM_BEAMS; c++) begin
          distance[c] <= distance[c] << 1;
        end
      end
    end
  end

  // Step to v = q - d
  logic base_moves;

  always_ff @(posedge clk) begin
    if (reset) begin
      base_moves  <= 1'b0;
      base_target <= '0;
    end else begin
      base_moves  <= (selected <= DISTANCE_W'(WINDOW)) && base_distance > signed'(SEQ_W'(selected));
      base_target <= packet_seq - seq_t'(selected);
    end
  end

  assign settled = settle == '0;

  // ---------------------------------------------------------------------------
  // Decisions at the end of frame
  // ---------------------------------------------------------------------------
  logic go_resync;

  // Under the provisional rules a beam that neither carries nor counts is an
  // outside packet wherever it would be dropped, behind or ahead
  assign is_outside = !synced || jump_exceeded || (packet_outvote && provisional
      && (packet_behind || (!packet_counts && base_distance > signed'(SEQ_W'(WINDOW)))));
  assign advance = !is_outside && base_moves;
  assign go_resync = is_outside && (packet_counts || packet_outvote) && quorum_agreed && !emit_jumping
      && !walk_busy;
  assign resync_fire = finish && good_packet && go_resync;
  assign resync_target = block_ceiling(
      packet_seq + {{(SEQ_W - OFFSET_W) {total.newest[OFFSET_W-1]}}, total.newest}
  );

  // ---------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (reset) begin
      synced    <= 1'b0;
      time_base <= '0;
      for (int c = 0; c < NUM_BEAMS; c++) begin
        reach[c]         <= '0;
        outside_valid[c] <= 1'b0;
        outside_seq[c]   <= '0;
      end
    end else begin
      // A beam pushed by the time base reaches just behind its window
      for (int c = 0; c < NUM_BEAMS; c++) begin
        if (synced && sdiff(
                time_base, head[c]
            ) >= WINDOW && sdiff(
                reach[c], time_base - seq_t'(WINDOW)
            ) < 0) begin
          reach[c] <= time_base - seq_t'(WINDOW);
        end
      end

      if (finish && good_packet && is_outside) begin
        outside_valid[packet_beam] <= 1'b1;
        outside_seq[packet_beam]   <= packet_seq;
      end

      if (finish && good_packet && !is_outside) begin
        if (sdiff(packet_seq, reach[packet_beam]) > 0) begin
          reach[packet_beam] <= packet_seq;
        end
        if (advance) begin
          time_base <= base_target;
          for (int c = 0; c < NUM_BEAMS; c++) begin
            if (!provisional || beam_counting[c]) begin
              outside_valid[c] <= 1'b0;
            end
          end
        end
      end

      if (resync_fire) begin
        synced    <= 1'b1;
        time_base <= resync_target - 1'b1;
        for (int c = 0; c < NUM_BEAMS; c++) begin
          reach[c]         <= resync_target - 1'b1;
          outside_valid[c] <= 1'b0;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Outage of every beam, until Q beams carry the time base again
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (reset || resync_fire) begin
      outage <= 1'b0;
    end else if (&beam_lost) begin
      outage <= 1'b1;
    end else if (finish && good_packet && base_carried) begin
      outage <= 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // Beams more than a window ahead
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (reset) begin
      beam_ahead <= '0;
    end else begin
      for (int c = 0; c < NUM_BEAMS; c++) begin
        beam_ahead[c] <= synced && sdiff(reach[c], time_base) > WINDOW;
      end
    end
  end

endmodule
