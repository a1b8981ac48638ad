// =============================================================================
// pmt_mem_window_reader.sv : guard, segments and bursts of window reads
// =============================================================================

// Occupancy outputs of the FIFOs that need none are left open
/* verilator lint_off PINCONNECTEMPTY */

module pmt_mem_window_reader
  import pmt_pkg::*;
  import pmt_mem_pkg::*;
#(
    parameter int TAG_W = 8
) (
    input logic                    clk,
    input logic                    reset,
    input logic [DRAM_ADDR_W-1:12] subband_ring_base,
    input logic [ RING_SLOT_W-1:0] ring_blocks,
    input logic [ RING_SLOT_W-1:0] max_delay,
    input logic                    ring_ok,

    // Requests from pmt_sb2
    input  logic                      req_valid,
    output logic                      req_ready,
    input  beam_t                     req_beam,
    input  subband_t                  req_subband,
    input  coarse_trial_t             req_trial,
    input  seq_t                      req_first_seq,
    input  logic          [      2:0] req_beats,
    input  logic          [TAG_W-1:0] req_tag,

    // Stage-2 grant per beam
    input logic                             grant_active     [NUM_BEAMS],
    input block_t                           grant_block      [NUM_BEAMS],
    input logic   [        RING_SLOT_W-1:0] grant_slot       [NUM_BEAMS],
    input block_t                           grant_first_block[NUM_BEAMS],
    input logic   [SUBBAND_RING_BLOCKS-1:0] bad_slots        [NUM_BEAMS],

    // Bursts and substituted segments towards the read port
    output logic                             entry_valid,
    input  logic                             entry_ready,
    output response_kind_t                   entry_kind,
    output logic           [            2:0] entry_beats,
    output logic                             entry_last,
    output logic           [      TAG_W-1:0] entry_tag,
    output beam_t                            entry_beam,
    output block_t                           entry_block,
    output logic           [DRAM_ADDR_W-1:0] entry_address,
    output logic           [RING_SLOT_W-1:0] entry_slot,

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

  localparam int SEGMENTS = 3;
  localparam int PRODUCT_W = SERIES_INDEX_W + RING_SLOT_W;
  localparam int SIGNED_W = 10;
  localparam int SLOT_INDEX_W = $clog2(SUBBAND_RING_BLOCKS);
  localparam int EVENT_GUARD = 0;
  localparam int EVENT_FLAGGED = 1;
  localparam int EVENT_BAD = 2;

  typedef logic signed [SIGNED_W-1:0] slot_signed_t;

  // Stage 1: request
  logic                                     valid1;
  beam_t                                    beam1;
  subband_t                                 subband1;
  coarse_trial_t                            trial1;
  seq_t                                     seq1;
  logic           [                    2:0] beats1;
  logic           [              TAG_W-1:0] tag1;

  // Stage 2: grant of the beam
  logic                                     valid2;
  beam_t                                    beam2;
  logic           [     SERIES_INDEX_W-1:0] series2;
  seq_t                                     seq2;
  logic           [                    2:0] beats2;
  logic           [              TAG_W-1:0] tag2;
  logic                                     active2;
  block_t                                   block2;
  logic           [        RING_SLOT_W-1:0] slot2;
  block_t                                   first2;
  logic           [SUBBAND_RING_BLOCKS-1:0] bad2;

  // Stage 3: distances and series offset
  logic                                     valid3;
  beam_t                                    beam3;
  logic           [          PRODUCT_W-1:0] product3;
  logic                                     half3;
  block_t                                   request_block3;
  logic           [                    2:0] beats3;
  logic           [              TAG_W-1:0] tag3;
  logic                                     active3;
  block_t                                   distance3;
  block_t                                   epoch_distance3;
  logic           [        RING_SLOT_W-1:0] slot3;
  logic           [SUBBAND_RING_BLOCKS-1:0] bad3;

  // Stage 4: segment classes and slots
  logic                                     valid4;
  beam_t                                    beam4;
  logic           [        DRAM_ADDR_W-1:0] series_base4;
  logic                                     half4;
  block_t                                   request_block4;
  logic           [              TAG_W-1:0] tag4;
  logic           [                    1:0] segments4;
  logic           [                    2:0] segment_beats4    [  SEGMENTS];
  logic                                     guard4            [  SEGMENTS];
  logic                                     flagged4          [  SEGMENTS];
  logic           [        RING_SLOT_W-1:0] segment_slot4     [  SEGMENTS];
  logic           [SUBBAND_RING_BLOCKS-1:0] bad4;

  // Stage 5: serializer
  logic                                     busy5;
  beam_t                                    beam5;
  logic           [              TAG_W-1:0] tag5;
  logic           [                    1:0] segments5;
  logic           [                    1:0] pointer5;
  logic                                     entries_done5;
  response_kind_t                           kind5             [  SEGMENTS];
  logic           [                    2:0] beats5            [  SEGMENTS];
  logic           [        DRAM_ADDR_W-1:0] address5          [  SEGMENTS];
  block_t                                   block5            [  SEGMENTS];
  logic           [        RING_SLOT_W-1:0] slot5             [  SEGMENTS];
  logic                                     merge5            [SEGMENTS-1];
  logic           [                    2:0] event_mask5;
  block_t                                   guard_block5;

  logic                                     advance;
  logic                                     finishing;
  logic                                     emit;
  logic           [                    1:0] next_pointer;
  logic           [                    2:0] group_beats;
  logic                                     event_push;
  logic           [                    7:0] event_code;
  logic           [                    2:0] event_clear;
  logic                                     event_in_ready;
  mem_event_t                               push_event;

  // Stage-4 helpers
  logic                                     distance_negative;
  logic                                     distance_large;
  logic           [                    8:0] distance_low;
  logic           [                    2:0] first_beats;
  logic           [                    2:0] second_beats;
  logic           [                    3:0] half_blocks;

  // Stage-5 load helpers
  response_kind_t                           load_kind         [  SEGMENTS];
  logic           [        DRAM_ADDR_W-1:0] load_address      [  SEGMENTS];
  logic                                     load_wrap         [  SEGMENTS];
  logic                                     load_page_end     [  SEGMENTS];
  logic           [                    2:0] load_mask;
  block_t                                   load_guard_block;

  // ---------------------------------------------------------------------------
  // Pipeline control
  // ---------------------------------------------------------------------------
  assign finishing = busy5 && (entries_done5 || (emit && entry_ready && next_pointer >= segments5)) &&
                     ((event_mask5 & ~event_clear) == 3'd0);
  assign advance = !busy5 || finishing;
  assign req_ready = advance && !reset_held;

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

  // ---------------------------------------------------------------------------
  // Stages 1 to 3
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (advance) begin
      beam1           <= req_beam;
      subband1        <= req_subband;
      trial1          <= req_trial;
      seq1            <= req_first_seq;
      beats1          <= req_beats;
      tag1            <= req_tag;

      beam2           <= beam1;
      series2         <= {beam1, subband1, trial1};
      seq2            <= seq1;
      beats2          <= beats1;
      tag2            <= tag1;
      active2         <= grant_active[beam1];
      block2          <= grant_block[beam1];
      slot2           <= grant_slot[beam1];
      first2          <= grant_first_block[beam1];
      bad2            <= bad_slots[beam1];

      beam3           <= beam2;
      product3        <= PRODUCT_W'(series2) * PRODUCT_W'(ring_blocks);
      half3           <= seq2[SAMPLE_INDEX_W-1];
      request_block3  <= block_t'(seq2 >> SAMPLE_INDEX_W);
      beats3          <= beats2;
      tag3            <= tag2;
      active3         <= active2;
      distance3       <= block2 - block_t'(seq2 >> SAMPLE_INDEX_W);
      epoch_distance3 <= block_t'(seq2 >> SAMPLE_INDEX_W) - first2;
      slot3           <= slot2;
      bad3            <= bad2;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 4: segments
  // ---------------------------------------------------------------------------
  // Segment j covers block B' + j. Its distance to the granted block is
  // distance3 - j, checked against the guard without a wide subtract.
  assign distance_negative = distance3[BLOCK_W-1];
  assign distance_large    = distance3[BLOCK_W-2:9] != '0;
  assign distance_low      = distance3[8:0];
  assign half_blocks       = 4'(half3) + 4'(beats3);
  assign first_beats       = (beats3 < (half3 ? 3'd1 : 3'd2)) ? beats3 : (half3 ? 3'd1 : 3'd2);
  assign second_beats      = (beats3 - first_beats > 3'd2) ? 3'd2 : beats3 - first_beats;

  always_ff @(posedge clk) begin
    if (advance) begin
      beam4             <= beam3;
      series_base4      <= {subband_ring_base, 12'd0} + (DRAM_ADDR_W'(product3) << 6);
      half4             <= half3;
      request_block4    <= request_block3;
      tag4              <= tag3;
      segments4         <= 2'(half_blocks[3:1] + 3'(half_blocks[0]));
      segment_beats4[0] <= first_beats;
      segment_beats4[1] <= second_beats;
      segment_beats4[2] <= beats3 - first_beats - second_beats;
      bad4              <= bad3;
      for (int j = 0; j < SEGMENTS; j++) begin
        guard4[j] <= !active3 || !ring_ok || distance_negative || distance_large ||
                     distance_low < 9'(unsigned'(j)) || distance_low > 9'(max_delay) + 9'(unsigned'(j));
        flagged4[j] <= signed'(epoch_distance3 + block_t'(j)) < 0;
        if (slot_signed_t'(slot3) - slot_signed_t'(distance_low) + slot_signed_t'(j) < 0) begin
          segment_slot4[j] <= RING_SLOT_W'(unsigned'(slot_signed_t'(slot3) - slot_signed_t'(distance_low) +
                                           slot_signed_t'(j) + slot_signed_t'(ring_blocks)));
        end else begin
          segment_slot4[j] <= RING_SLOT_W'(unsigned'(slot_signed_t'(slot3) - slot_signed_t'(distance_low) +
                                           slot_signed_t'(j)));
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 5: bursts
  // ---------------------------------------------------------------------------
  always_comb begin
    load_mask        = 3'd0;
    load_guard_block = request_block4;
    for (int j = SEGMENTS - 1; j >= 0; j--) begin
      load_address[j]  = series_base4 + (DRAM_ADDR_W'(segment_slot4[j]) << 6) +
                         ((j == 0 && half4) ? DRAM_ADDR_W'(32) : '0);
      load_wrap[j] = segment_slot4[j] == ring_blocks - 8'd1;
      load_page_end[j] = load_address[j][11:6] == 6'h3F;
      if (guard4[j]) begin
        load_kind[j] = KIND_INVALID;
      end else if (flagged4[j]) begin
        load_kind[j] = KIND_FLAGGED;
      end else if (bad4[SLOT_INDEX_W'(segment_slot4[j])]) begin
        load_kind[j] = KIND_INVALID;
      end else begin
        load_kind[j] = KIND_DRAM;
      end
      if (2'(unsigned'(j)) < segments4) begin
        if (guard4[j]) begin
          load_mask[EVENT_GUARD] = 1'b1;
          load_guard_block       = request_block4 + block_t'(j);
        end else if (flagged4[j]) begin
          load_mask[EVENT_FLAGGED] = 1'b1;
        end else if (bad4[SLOT_INDEX_W'(segment_slot4[j])]) begin
          load_mask[EVENT_BAD] = 1'b1;
        end
      end
    end
  end

  always_comb begin
    case (pointer5)
      2'd0: begin
        group_beats  = beats5[0] + (merge5[0] ? beats5[1] + (merge5[1] ? beats5[2] : 3'd0) : 3'd0);
        next_pointer = merge5[0] ? (merge5[1] ? 2'd3 : 2'd2) : 2'd1;
      end
      2'd1: begin
        group_beats  = beats5[1] + (merge5[1] ? beats5[2] : 3'd0);
        next_pointer = merge5[1] ? 2'd3 : 2'd2;
      end
      default: begin
        group_beats  = beats5[2];
        next_pointer = 2'd3;
      end
    endcase
  end

  assign emit          = busy5 && !entries_done5;
  assign entry_valid   = emit;
  assign entry_kind    = kind5[pointer5];
  assign entry_beats   = group_beats;
  assign entry_last    = next_pointer >= segments5;
  assign entry_tag     = tag5;
  assign entry_beam    = beam5;
  assign entry_block   = block5[pointer5];
  assign entry_address = address5[pointer5];
  assign entry_slot    = slot5[pointer5];

  always_ff @(posedge clk) begin
    if (reset) begin
      busy5         <= 1'b0;
      pointer5      <= '0;
      entries_done5 <= 1'b0;
      event_mask5   <= '0;
    end else if (advance) begin
      busy5         <= valid4;
      pointer5      <= '0;
      entries_done5 <= 1'b0;
      event_mask5   <= valid4 ? load_mask : 3'd0;
    end else begin
      if (emit && entry_ready) begin
        pointer5      <= next_pointer;
        entries_done5 <= next_pointer >= segments5;
      end
      event_mask5 <= event_mask5 & ~event_clear;
    end
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      beam5        <= beam4;
      tag5         <= tag4;
      segments5    <= segments4;
      guard_block5 <= load_guard_block;
      for (int j = 0; j < SEGMENTS; j++) begin
        kind5[j]    <= load_kind[j];
        beats5[j]   <= segment_beats4[j];
        address5[j] <= load_address[j];
        block5[j]   <= request_block4 + block_t'(j);
        slot5[j]    <= segment_slot4[j];
      end
      for (int j = 0; j < SEGMENTS - 1; j++) begin
        merge5[j] <= 2'(unsigned'(j + 1)) < segments4 && load_kind[j] == KIND_DRAM &&
                     load_kind[j+1] == KIND_DRAM && !load_wrap[j] && !load_page_end[j];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Events, one per class and request
  // ---------------------------------------------------------------------------
  always_comb begin
    event_push  = 1'b0;
    event_code  = MEM_WINDOW_GUARD;
    event_clear = 3'd0;
    push_event  = make_event(1'b1, 1'b1, MEM_WINDOW_GUARD, beam5, block_info(2'd0, guard_block5));
    if (busy5 && event_in_ready) begin
      if (event_mask5[EVENT_GUARD]) begin
        event_push  = 1'b1;
        event_clear = 3'b001;
      end else if (event_mask5[EVENT_FLAGGED]) begin
        event_push  = 1'b1;
        event_code  = MEM_WINDOW_FLAGGED;
        event_clear = 3'b010;
        push_event  = make_event(1'b1, 1'b0, event_code, beam5, 32'd0);
      end else if (event_mask5[EVENT_BAD]) begin
        event_push  = 1'b1;
        event_code  = MEM_WINDOW_BAD_SLOT;
        event_clear = 3'b100;
        push_event  = make_event(1'b1, 1'b0, event_code, beam5, 32'd0);
      end
    end
  end

  pmt_sync_fifo #(
      .WIDTH($bits(mem_event_t)),
      .DEPTH(4)
  ) u_events (
      .clk      (clk),
      .reset    (reset),
      .in_valid (event_push),
      .in_ready (event_in_ready),
      .in_data  (push_event),
      .out_valid(event_valid),
      .out_ready(event_ready),
      .out_data (event_data),
      // Room is checked by in_ready
      .count    ()
  );

endmodule
