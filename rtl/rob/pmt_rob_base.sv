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
    input  logic                  finish,
    input  logic                  good_packet,
    // Window
    input  seq_t                  head            [NUM_BEAMS],
    input  logic  [NUM_BEAMS-1:0] beam_lost,
    input  logic                  walk_busy,
    input  logic                  emit_jumping,
    // Time base
    output logic                  synced,
    output seq_t                  time_base,
    output logic                  is_outside,
    output logic                  advance,
    output logic                  resync_fire,
    output seq_t                  resync_target,
    output logic                  settled,
    output logic  [NUM_BEAMS-1:0] beam_ahead
);

  localparam int WINDOW = ROB_WINDOW;
  localparam int LEVELS = (NUM_BEAMS > 1) ? $clog2(NUM_BEAMS) : 1;
  localparam int LEAVES = 1 << LEVELS;
  localparam int OFFSET_W = 16;
  localparam int SETTLE_W = $clog2(LEVELS + 3);

  // ---------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------
  seq_t                          reach        [NUM_BEAMS];
  logic                          outside_valid[NUM_BEAMS];
  seq_t                          outside_seq  [NUM_BEAMS];

  logic signed [      SEQ_W-1:0] max_jump;
  logic        [NUM_COUNT_W-1:0] quorum;

  assign max_jump = signed'({16'd0, cfg_max_jump});
  assign quorum = (cfg_resync_beams == 4'd0) ? NUM_COUNT_W'(1)
      : (int'(cfg_resync_beams) > NUM_BEAMS) ? NUM_COUNT_W'(NUM_BEAMS)
      : NUM_COUNT_W'(cfg_resync_beams);

  // ---------------------------------------------------------------------------
  // Per-beam comparisons at the header lookup
  // ---------------------------------------------------------------------------
  logic        [  NUM_BEAMS-1:0] reach_hit;
  logic        [  NUM_BEAMS-1:0] consistent;
  logic        [  NUM_BEAMS-1:0] beam_live;
  logic        [NUM_COUNT_W-1:0] configured;
  logic        [   OFFSET_W-1:0] ahead_offset    [NUM_BEAMS];
  logic signed [      SEQ_W-1:0] base_distance;
  logic signed [      SEQ_W-1:0] lookup_distance;
  logic                          jump_exceeded;

  // The jump limit is compared at the lookup, with the distance, to keep the
  // configuration register out of the end-of-frame decision
  assign lookup_distance = sdiff(packet_seq, time_base);

  always_ff @(posedge clk) begin
    if (reset) begin
      reach_hit     <= '0;
      consistent    <= '0;
      beam_live     <= '0;
      configured    <= '0;
      base_distance <= '0;
      jump_exceeded <= 1'b0;
      for (int c = 0; c < NUM_BEAMS; c++) begin
        ahead_offset[c] <= '0;
      end
    end else if (lookup) begin
      beam_live     <= ~beam_lost;
      configured    <= quorum;
      base_distance <= lookup_distance;
      jump_exceeded <= lookup_distance > max_jump || lookup_distance < -max_jump;
      for (int c = 0; c < NUM_BEAMS; c++) begin
        logic signed [SEQ_W-1:0] distance;
        logic                    agrees;
        distance = sdiff(outside_seq[c], packet_seq);
        agrees   = outside_valid[c] && distance <= max_jump && distance >= -max_jump;
        reach_hit[c] <= (beam_t'(c) == packet_beam) || (sdiff(reach[c], packet_seq) >= 0);
        consistent[c] <= (beam_t'(c) == packet_beam) || agrees;
        ahead_offset[c] <= (beam_t'(c) != packet_beam && agrees && distance > 0)
            ? distance[OFFSET_W-1:0] : '0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Reduction tree, one level per cycle
  // ---------------------------------------------------------------------------
  // Counts and the newest consistent offset settle LEVELS cycles after the
  // comparisons, long before the end of a good packet.
  typedef struct packed {
    logic [NUM_COUNT_W-1:0] hits;
    logic [NUM_COUNT_W-1:0] agreeing;
    logic [NUM_COUNT_W-1:0] live;
    logic [OFFSET_W-1:0]    newest;
  } node_t;

  for (genvar level = 0; level <= LEVELS; level++) begin : g_level
    localparam int NODES = LEAVES >> level;
    node_t node[NODES];

    if (level == 0) begin : g_leaves
      always_comb begin
        for (int i = 0; i < NODES; i++) begin
          node[i] = '0;
          if (i < NUM_BEAMS) begin
            node[i].hits     = NUM_COUNT_W'(reach_hit[i]);
            node[i].agreeing = NUM_COUNT_W'(consistent[i]);
            node[i].live     = NUM_COUNT_W'(beam_live[i]);
            node[i].newest   = ahead_offset[i];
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
            node[i].hits     <= left.hits + right.hits;
            node[i].agreeing <= left.agreeing + right.agreeing;
            node[i].live     <= left.live + right.live;
            node[i].newest   <= (left.newest > right.newest) ? left.newest : right.newest;
          end
        end
      end
    end
  end

  node_t total;
  logic [SETTLE_W-1:0] settle;

  assign total   = g_level[LEVELS].node[0];
  assign settled = settle == '0;

  // ---------------------------------------------------------------------------
  // Quorum in force
  // ---------------------------------------------------------------------------
  // The quorum is limited to the beams that are not lost, so that beams that
  // send nothing cannot hold the time base
  logic [NUM_COUNT_W-1:0] in_force;
  logic                   quorum_reached;
  logic                   quorum_agreed;

  always_comb begin
    in_force = (total.live < configured) ? total.live : configured;
    if (in_force == '0) begin
      in_force = NUM_COUNT_W'(1);
    end
  end

  always_ff @(posedge clk) begin
    if (reset) begin
      quorum_reached <= 1'b0;
      quorum_agreed  <= 1'b0;
    end else begin
      quorum_reached <= total.hits >= in_force;
      quorum_agreed  <= total.agreeing >= in_force;
    end
  end

  always_ff @(posedge clk) begin
    if (reset) begin
      settle <= '0;
    end else if (lookup) begin
      settle <= SETTLE_W'(LEVELS + 2);
    end else if (settle != '0) begin
      settle <= settle - 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Decisions at the end of frame
  // ---------------------------------------------------------------------------
  logic go_resync;

  assign is_outside = !synced || jump_exceeded;
  assign advance = !is_outside && base_distance > 0 && quorum_reached;
  assign go_resync = is_outside && quorum_agreed && !emit_jumping && !walk_busy;
  assign resync_fire = finish && good_packet && go_resync;
  assign resync_target = block_ceiling(packet_seq + seq_t'(total.newest));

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
          time_base <= packet_seq;
          for (int c = 0; c < NUM_BEAMS; c++) begin
            outside_valid[c] <= 1'b0;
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
