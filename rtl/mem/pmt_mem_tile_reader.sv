// =============================================================================
// pmt_mem_tile_reader.sv : guard and address of stage-1 tile reads
// =============================================================================

// Occupancy outputs of the FIFOs that need none are left open
/* verilator lint_off PINCONNECTEMPTY */

module pmt_mem_tile_reader
  import pmt_pkg::*;
  import pmt_mem_pkg::*;
(
    input logic                    clk,
    input logic                    reset,
    input logic [DRAM_ADDR_W-1:12] input_ring_base,

    // Requests from pmt_sb1
    input  logic                     req_valid,
    output logic                     req_ready,
    input  beam_t                    req_beam,
    input  seq_t                     req_seq,
    input  logic  [TILE_INDEX_W-1:0] req_tile,

    // Stage-1 grant per beam
    input logic                           grant_active   [NUM_BEAMS],
    input block_t                         grant_block    [NUM_BEAMS],
    input logic   [     INPUT_SLOT_W-1:0] grant_slot     [NUM_BEAMS],
    input seq_t                           grant_first_seq[NUM_BEAMS],
    input logic   [INPUT_RING_BLOCKS-1:0] bad_slots      [NUM_BEAMS],

    // Classified requests towards the read port
    output logic                             entry_valid,
    input  logic                             entry_ready,
    output response_kind_t                   entry_kind,
    output beam_t                            entry_beam,
    output block_t                           entry_block,
    output logic           [DRAM_ADDR_W-1:0] entry_address,

    // Read slot of every DRAM entry, for the ring checker
    output logic [INPUT_SLOT_W-1:0] entry_slot,

    output logic       event_valid,
    input  logic       event_ready,
    output mem_event_t event_data
);

  // Ports closed by reset follow it one cycle later from this flop, so that
  // no output depends on the reset input through logic
  logic reset_held;

  always_ff @(posedge clk) begin
    reset_held <= reset;
  end

  localparam int OFFSET_W = BEAM_W + INPUT_SLOT_W + SAMPLE_INDEX_W + CHANNEL_W;

  // Stage 1: request
  logic                                   valid1;
  beam_t                                  beam1;
  seq_t                                   seq1;
  logic           [     TILE_INDEX_W-1:0] tile1;

  // Stage 2: grant of the beam
  logic                                   valid2;
  beam_t                                  beam2;
  seq_t                                   seq2;
  logic           [     TILE_INDEX_W-1:0] tile2;
  logic                                   active2;
  block_t                                 block2;
  logic           [     INPUT_SLOT_W-1:0] slot2;
  seq_t                                   first2;
  logic           [INPUT_RING_BLOCKS-1:0] bad2;

  // Stage 3: distances
  logic                                   valid3;
  beam_t                                  beam3;
  seq_t                                   seq3;
  logic           [     TILE_INDEX_W-1:0] tile3;
  logic                                   active3;
  block_t                                 distance3;
  logic                                   before_first3;
  logic           [     INPUT_SLOT_W-1:0] slot3;
  logic           [INPUT_RING_BLOCKS-1:0] bad3;

  // Stage 4: classified entry
  logic                                   valid4;
  response_kind_t                         kind4;
  logic           [                  7:0] counter4;
  logic                                   log4;

  logic                                   advance;
  logic                                   need_event;
  logic                                   event_in_ready;
  logic                                   guard3;
  block_t                                 request_block3;
  logic           [         OFFSET_W-1:0] offset3;

  assign need_event = valid4 && kind4 != KIND_DRAM;
  assign advance = !valid4 || (entry_ready && (event_in_ready || !need_event));
  assign req_ready = advance && !reset_held;
  assign entry_valid = valid4 && (event_in_ready || !need_event);

  // ---------------------------------------------------------------------------
  // Pipeline
  // ---------------------------------------------------------------------------
  assign request_block3 = block_t'(seq3 >> SAMPLE_INDEX_W);
  assign guard3 = !active3 || distance3[BLOCK_W-1] || distance3 > block_t'(INPUT_HISTORY_BLOCKS);
  assign offset3 = {beam3, slot3, seq3[SAMPLE_INDEX_W-1:0], CHANNEL_W'(tile3) << 7};

  always_ff @(posedge clk) begin
    if (reset) begin
      valid1 <= 1'b0;
      valid2 <= 1'b0;
      valid3 <= 1'b0;
      valid4 <= 1'b0;
    end else if (advance) begin
      valid1 <= req_valid && req_ready;
      valid2 <= valid1;
      valid3 <= valid2;
      valid4 <= valid3;
    end
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      beam1         <= req_beam;
      seq1          <= req_seq;
      tile1         <= req_tile;

      beam2         <= beam1;
      seq2          <= seq1;
      tile2         <= tile1;
      active2       <= grant_active[beam1];
      block2        <= grant_block[beam1];
      slot2         <= grant_slot[beam1];
      first2        <= grant_first_seq[beam1];
      bad2          <= bad_slots[beam1];

      beam3         <= beam2;
      seq3          <= seq2;
      tile3         <= tile2;
      active3       <= active2;
      distance3     <= block2 - block_t'(seq2 >> SAMPLE_INDEX_W);
      before_first3 <= signed'(seq2 - first2) < 0;
      slot3         <= slot2 - INPUT_SLOT_W'(block2 - block_t'(seq2 >> SAMPLE_INDEX_W));
      bad3          <= bad2;

      if (guard3) begin
        kind4    <= KIND_INVALID;
        counter4 <= MEM_TILE_GUARD;
        log4     <= 1'b1;
      end else if (before_first3) begin
        kind4    <= KIND_FLAGGED;
        counter4 <= MEM_TILE_FLAGGED;
        log4     <= 1'b0;
      end else if (bad3[slot3]) begin
        kind4    <= KIND_INVALID;
        counter4 <= MEM_TILE_BAD_SLOT;
        log4     <= 1'b0;
      end else begin
        kind4    <= KIND_DRAM;
        counter4 <= '0;
        log4     <= 1'b0;
      end
      entry_beam    <= beam3;
      entry_block   <= request_block3;
      entry_slot    <= slot3;
      entry_address <= {input_ring_base, 12'd0} + DRAM_ADDR_W'(offset3);
    end
  end

  assign entry_kind = kind4;

  // ---------------------------------------------------------------------------
  // Events
  // ---------------------------------------------------------------------------
  pmt_sync_fifo #(
      .WIDTH($bits(mem_event_t)),
      .DEPTH(4)
  ) u_events (
      .clk      (clk),
      .reset    (reset),
      .in_valid (need_event && entry_ready),
      .in_ready (event_in_ready),
      .in_data  (make_event(1'b1, log4, counter4, entry_beam, block_info(2'd0, entry_block))),
      .out_valid(event_valid),
      .out_ready(event_ready),
      .out_data (event_data),
      // Room is checked by in_ready
      .count    ()
  );

endmodule
