// =============================================================================
// pmt_mem_token_ctrl.sv : stage tokens, grants and subband ring pacing
// =============================================================================

// Occupancy outputs of the FIFOs that need none are left open
/* verilator lint_off PINCONNECTEMPTY */

module pmt_mem_token_ctrl
  import pmt_pkg::*;
  import pmt_mem_pkg::*;
(
    input logic                   clk,
    input logic                   reset,
    input logic [RING_SLOT_W-1:0] ring_blocks,
    input logic [  PENDING_W-1:0] subband_lead,

    // Input blocks that became readable
    input  logic                             readable_valid,
    output logic                             readable_ready,
    input  block_token_t                     readable_token,
    input  logic          [INPUT_SLOT_W-1:0] readable_slot,
    input  sample_index_t                    readable_first,

    // Subband blocks that became readable
    input  logic                           subband_valid,
    output logic                           subband_ready,
    input  block_token_t                   subband_token,
    input  logic         [RING_SLOT_W-1:0] subband_slot,

    // Stage tokens
    pmt_token_if.source sb1_token,
    pmt_token_if.sink   sb1_done,
    pmt_token_if.source sb2_token,
    pmt_token_if.sink   sb2_done,

    // Stage-1 completion towards the writers
    output logic                           stage1_done_valid,
    output beam_t                          stage1_done_beam,
    output logic                           marker_valid,
    input  logic                           marker_ready,
    output block_token_t                   marker_token,
    output logic         [RING_SLOT_W-1:0] marker_slot,

    // Failed series writes
    input logic                    bad_set_valid,
    input beam_t                   bad_set_beam,
    input logic  [RING_SLOT_W-1:0] bad_set_slot,

    // Grants per beam
    output logic                             grant1_active     [NUM_BEAMS],
    output block_t                           grant1_block      [NUM_BEAMS],
    output logic   [       INPUT_SLOT_W-1:0] grant1_slot       [NUM_BEAMS],
    output seq_t                             grant1_first_seq  [NUM_BEAMS],
    output logic   [        RING_SLOT_W-1:0] write_slot        [NUM_BEAMS],
    output logic                             grant2_active     [NUM_BEAMS],
    output block_t                           grant2_block      [NUM_BEAMS],
    output logic   [        RING_SLOT_W-1:0] grant2_slot       [NUM_BEAMS],
    output block_t                           grant2_first_block[NUM_BEAMS],
    output logic   [SUBBAND_RING_BLOCKS-1:0] bad_slots         [NUM_BEAMS],

    output logic       event1_valid,
    input  logic       event1_ready,
    output mem_event_t event1_data,
    output logic       event2_valid,
    input  logic       event2_ready,
    output mem_event_t event2_data
);

  // Ports closed by reset follow it one cycle later from this flop, so that
  // no output depends on the reset input through logic
  logic reset_held;

  always_ff @(posedge clk) begin
    reset_held <= reset;
  end

  typedef struct packed {
    block_token_t            token;
    logic [INPUT_SLOT_W-1:0] slot;
    sample_index_t           first;
  } stage1_entry_t;

  typedef struct packed {
    block_token_t           token;
    logic [RING_SLOT_W-1:0] slot;
  } stage2_entry_t;

  // At most three blocks per beam wait in either queue
  localparam int STAGE1_DEPTH = 3 * NUM_BEAMS;
  localparam int STAGE2_DEPTH = 3 * NUM_BEAMS;

  // Stage-1 queue, candidate and offer
  stage1_entry_t                   stage1_push;
  stage1_entry_t                   stage1_head;
  logic                            stage1_head_valid;
  logic                            stage1_head_pop;
  logic                            candidate1_valid;
  stage1_entry_t                   candidate1;
  logic                            candidate1_eligible;
  logic                            grant1;
  beam_t                           grant1_beam;

  // Stage-2 queue, candidate and offer
  stage2_entry_t                   stage2_push;
  stage2_entry_t                   stage2_head;
  logic                            stage2_head_valid;
  logic                            stage2_head_pop;
  logic                            candidate2_valid;
  stage2_entry_t                   candidate2;
  logic                            candidate2_eligible;
  logic                            grant2;
  beam_t                           grant2_beam;

  // Per-beam state
  logic                            write_started       [NUM_BEAMS];
  logic                            grant1_bank         [NUM_BEAMS];
  logic                            grant1_epoch        [NUM_BEAMS];
  logic          [  PENDING_W-1:0] pending2            [NUM_BEAMS];

  // Done tokens
  logic                            done1_take;
  logic                            done1_match;
  beam_t                           done1_beam;
  logic                            done2_take;
  logic                            done2_match;
  beam_t                           done2_beam;
  logic                            event1_in_ready;
  logic                            event2_in_ready;
  logic          [RING_SLOT_W-1:0] next_write_slot;

  // ---------------------------------------------------------------------------
  // Stage-1 queue
  // ---------------------------------------------------------------------------
  assign stage1_push.token = readable_token;
  assign stage1_push.slot  = readable_slot;
  assign stage1_push.first = readable_first;

  pmt_sync_fifo #(
      .WIDTH($bits(stage1_entry_t)),
      .DEPTH(STAGE1_DEPTH)
  ) u_stage1_queue (
      .clk      (clk),
      .reset    (reset),
      .in_valid (readable_valid),
      .in_ready (readable_ready),
      .in_data  (stage1_push),
      .out_valid(stage1_head_valid),
      .out_ready(stage1_head_pop),
      .out_data (stage1_head),
      // Room is checked by in_ready
      .count    ()
  );

  // The candidate register breaks the path from the queue head to the grant
  assign stage1_head_pop = stage1_head_valid && (!candidate1_valid || grant1);
  assign candidate1_eligible = candidate1_valid && !sb1_token.valid &&
                               !grant1_active[candidate1.token.beam] &&
                               pending2[candidate1.token.beam] <= subband_lead;
  assign grant1 = candidate1_eligible;
  assign grant1_beam = candidate1.token.beam;

  always_ff @(posedge clk) begin
    if (reset) begin
      candidate1_valid <= 1'b0;
    end else if (stage1_head_pop) begin
      candidate1_valid <= 1'b1;
    end else if (grant1) begin
      candidate1_valid <= 1'b0;
    end
  end

  // A grant needs the port empty, so ready only decides whether a token
  // offered now stays. ready reaches the valid flop through one gate.
  logic token1_valid_next;

  pmt_pick u_token1_pick (
      .select  (sb1_token.ready),
      .select_n(!sb1_token.ready),
      .chosen  (!reset && grant1),
      .other   (!reset && (grant1 || sb1_token.valid)),
      .result  (token1_valid_next)
  );

  always_ff @(posedge clk) begin
    sb1_token.valid <= token1_valid_next;
  end

  always_ff @(posedge clk) begin
    if (stage1_head_pop) begin
      candidate1 <= stage1_head;
    end
    if (grant1) begin
      sb1_token.token <= candidate1.token;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage-2 queue
  // ---------------------------------------------------------------------------
  assign stage2_push.token = subband_token;
  assign stage2_push.slot  = subband_slot;

  pmt_sync_fifo #(
      .WIDTH($bits(stage2_entry_t)),
      .DEPTH(STAGE2_DEPTH)
  ) u_stage2_queue (
      .clk      (clk),
      .reset    (reset),
      .in_valid (subband_valid),
      .in_ready (subband_ready),
      .in_data  (stage2_push),
      .out_valid(stage2_head_valid),
      .out_ready(stage2_head_pop),
      .out_data (stage2_head),
      // Room is checked by in_ready
      .count    ()
  );

  assign stage2_head_pop = stage2_head_valid && (!candidate2_valid || grant2);
  assign candidate2_eligible = candidate2_valid && !sb2_token.valid &&
                               !grant2_active[candidate2.token.beam];
  assign grant2 = candidate2_eligible;
  assign grant2_beam = candidate2.token.beam;

  always_ff @(posedge clk) begin
    if (reset) begin
      candidate2_valid <= 1'b0;
    end else if (stage2_head_pop) begin
      candidate2_valid <= 1'b1;
    end else if (grant2) begin
      candidate2_valid <= 1'b0;
    end
  end

  // A grant needs the port empty, so ready only decides whether a token
  // offered now stays. ready reaches the valid flop through one gate.
  logic token2_valid_next;

  pmt_pick u_token2_pick (
      .select  (sb2_token.ready),
      .select_n(!sb2_token.ready),
      .chosen  (!reset && grant2),
      .other   (!reset && (grant2 || sb2_token.valid)),
      .result  (token2_valid_next)
  );

  always_ff @(posedge clk) begin
    sb2_token.valid <= token2_valid_next;
  end

  always_ff @(posedge clk) begin
    if (stage2_head_pop) begin
      candidate2 <= stage2_head;
    end
    if (grant2) begin
      sb2_token.token <= candidate2.token;
    end
  end

  // ---------------------------------------------------------------------------
  // Done tokens
  // ---------------------------------------------------------------------------
  assign sb1_done.ready = !reset_held && event1_in_ready && marker_ready;
  assign sb2_done.ready = !reset_held && event2_in_ready;
  assign done1_take = sb1_done.valid && sb1_done.ready;
  assign done2_take = sb2_done.valid && sb2_done.ready;
  assign done1_beam = sb1_done.token.beam;
  assign done2_beam = sb2_done.token.beam;
  assign done1_match = grant1_active[done1_beam] && grant1_block[done1_beam] == sb1_done.token.block;
  assign done2_match = grant2_active[done2_beam] && grant2_block[done2_beam] == sb2_done.token.block;

  assign stage1_done_valid = done1_take && done1_match;
  assign stage1_done_beam = done1_beam;

  assign marker_valid = done1_take && done1_match;
  assign marker_token.beam = done1_beam;
  assign marker_token.block = grant1_block[done1_beam];
  assign marker_token.bank = grant1_bank[done1_beam];
  assign marker_token.epoch_start = grant1_epoch[done1_beam];
  assign marker_slot = write_slot[done1_beam];

  pmt_sync_fifo #(
      .WIDTH($bits(mem_event_t)),
      .DEPTH(2)
  ) u_events1 (
      .clk      (clk),
      .reset    (reset),
      .in_valid (done1_take && !done1_match),
      .in_ready (event1_in_ready),
      .in_data  (make_event(1'b1, 1'b1, MEM_TOKEN_ERROR, done1_beam, {5'd0, sb1_done.token.block})),
      .out_valid(event1_valid),
      .out_ready(event1_ready),
      .out_data (event1_data),
      // Room is checked by in_ready
      .count    ()
  );

  pmt_sync_fifo #(
      .WIDTH($bits(mem_event_t)),
      .DEPTH(2)
  ) u_events2 (
      .clk(clk),
      .reset(reset),
      .in_valid(done2_take && !done2_match),
      .in_ready(event2_in_ready),
      .in_data(make_event(
          1'b1, 1'b1, MEM_TOKEN_ERROR, done2_beam, {1'b1, 4'd0, sb2_done.token.block}
      )),
      .out_valid(event2_valid),
      .out_ready(event2_ready),
      .out_data(event2_data),
      // Room is checked by in_ready
      .count()
  );

  // ---------------------------------------------------------------------------
  // Per-beam grants
  // ---------------------------------------------------------------------------
  assign next_write_slot = !write_started[grant1_beam] ? '0 :
                           (write_slot[grant1_beam] == ring_blocks - 8'd1) ? '0 :
                           write_slot[grant1_beam] + 8'd1;

  for (genvar beam = 0; beam < NUM_BEAMS; beam++) begin : g_beam
    logic grant1_here;
    logic grant2_here;
    logic done1_here;
    logic done2_here;

    assign grant1_here = grant1 && grant1_beam == beam_t'(beam);
    assign grant2_here = grant2 && grant2_beam == beam_t'(beam);
    assign done1_here  = done1_take && done1_match && done1_beam == beam_t'(beam);
    assign done2_here  = done2_take && done2_match && done2_beam == beam_t'(beam);

    always_ff @(posedge clk) begin
      if (reset) begin
        grant1_active[beam] <= 1'b0;
        grant2_active[beam] <= 1'b0;
        write_started[beam] <= 1'b0;
        write_slot[beam]    <= '0;
        pending2[beam]      <= '0;
        bad_slots[beam]     <= '0;
      end else begin
        if (grant1_here) begin
          grant1_active[beam] <= 1'b1;
          write_started[beam] <= 1'b1;
          write_slot[beam]    <= next_write_slot;
        end else if (done1_here) begin
          grant1_active[beam] <= 1'b0;
        end

        if (grant2_here) begin
          grant2_active[beam] <= 1'b1;
        end else if (done2_here) begin
          grant2_active[beam] <= 1'b0;
        end

        pending2[beam] <= pending2[beam] + PENDING_W'(grant1_here) - PENDING_W'(done2_here);

        // A failed write marks its slot after the grant clears it
        for (int slot = 0; slot < SUBBAND_RING_BLOCKS; slot++) begin
          if (bad_set_valid && bad_set_beam == beam_t'(beam) &&
              bad_set_slot == RING_SLOT_W'(unsigned'(slot))) begin
            bad_slots[beam][slot] <= 1'b1;
          end else if (grant1_here && next_write_slot == RING_SLOT_W'(unsigned'(slot))) begin
            bad_slots[beam][slot] <= 1'b0;
          end
        end
      end
    end

    always_ff @(posedge clk) begin
      if (grant1_here) begin
        grant1_block[beam] <= candidate1.token.block;
        grant1_slot[beam]  <= candidate1.slot;
        grant1_bank[beam]  <= candidate1.token.bank;
        grant1_epoch[beam] <= candidate1.token.epoch_start;
        if (candidate1.token.epoch_start) begin
          grant1_first_seq[beam] <= {candidate1.token.block, candidate1.first};
        end
      end
      if (grant2_here) begin
        grant2_block[beam] <= candidate2.token.block;
        grant2_slot[beam]  <= candidate2.slot;
        if (candidate2.token.epoch_start) begin
          grant2_first_block[beam] <= candidate2.token.block;
        end
      end
    end
  end

endmodule
