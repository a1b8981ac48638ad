// =============================================================================
// pmt_mem_series_writer.sv : coarse series blocks into the subband ring
// =============================================================================

// Occupancy outputs of the FIFOs that need none are left open
/* verilator lint_off PINCONNECTEMPTY */

module pmt_mem_series_writer
  import pmt_pkg::*;
  import pmt_mem_pkg::*;
(
    input logic                    clk,
    input logic                    reset,
    input logic [DRAM_ADDR_W-1:12] subband_ring_base,
    input logic [ RING_SLOT_W-1:0] ring_blocks,
    input logic                    ring_ok,
    input logic [            15:0] timeout_cycles,
    input logic                    fatal,

    pmt_series_write_if.manager series_write,

    // Stage-1 grant per beam
    input logic                     grant_active[NUM_BEAMS],
    input block_t                   grant_block [NUM_BEAMS],
    input logic   [RING_SLOT_W-1:0] grant_slot  [NUM_BEAMS],

    // Write channel
    output logic                   burst_valid,
    input  logic                   burst_grant,
    output logic [DRAM_ADDR_W-1:0] burst_address,
    output logic [            7:0] burst_len,
    output logic                   w_valid,
    input  logic                   w_ready,
    output logic [DRAM_DATA_W-1:0] w_data,
    output logic                   w_last,
    input  logic                   b_valid,
    output logic                   b_ready,
    input  logic [            1:0] b_resp,
    input  logic                   b_present,

    // Block ends from sb1_done, and blocks readable by stage 2
    input  logic                           marker_valid,
    output logic                           marker_ready,
    input  block_token_t                   marker_token,
    input  logic         [RING_SLOT_W-1:0] marker_slot,
    output logic                           subband_valid,
    input  logic                           subband_ready,
    output block_token_t                   subband_token,
    output logic         [RING_SLOT_W-1:0] subband_slot,

    // Failed writes
    output logic                    bad_set_valid,
    output beam_t                   bad_set_beam,
    output logic  [RING_SLOT_W-1:0] bad_set_slot,

    // Events
    output logic       writer_event_valid,
    input  logic       writer_event_ready,
    output mem_event_t writer_event_data,
    output logic       tracker_event_valid,
    input  logic       tracker_event_ready,
    output mem_event_t tracker_event_data,
    output logic       timer_event_valid,
    input  logic       timer_event_ready,
    output mem_event_t timer_event_data,
    output logic       fatal_request,
    output logic       quarantined
);

  typedef enum logic [2:0] {
    STATE_IDLE,
    STATE_LOOKUP,
    STATE_MULTIPLY,
    STATE_ADDRESS,
    STATE_DECIDE,
    STATE_REQUEST,
    STATE_STREAM,
    STATE_DROP
  } state_t;

  typedef struct packed {
    logic                   marker;
    beam_t                  beam;
    logic [RING_SLOT_W-1:0] slot;
    block_t                 block;
    logic                   bank;
    logic                   epoch;
  } track_entry_t;

  localparam int PRODUCT_W = SERIES_INDEX_W + RING_SLOT_W;
  localparam int unsigned TRACK_DEPTH = MAX_OUTSTANDING + unsigned'(NUM_BEAMS);
  localparam int TRACK_COUNT_W = $clog2(TRACK_DEPTH + 1);
  localparam int BURST_COUNT_W = $clog2(MAX_OUTSTANDING + 1);

  state_t                            state;
  beam_t                             beam;
  block_t                            block;
  logic         [SERIES_INDEX_W-1:0] series;
  logic                              active;
  block_t                            granted_block;
  logic         [   RING_SLOT_W-1:0] slot;
  logic         [     PRODUCT_W-1:0] product;
  logic                              reject;
  logic                              last_beat;
  logic                              may_proceed;
  logic                              proceed;

  // Marker holding register
  logic                              marker_held;
  track_entry_t                      marker_entry;

  // Tracking
  track_entry_t                      burst_entry;
  logic                              burst_push;
  logic                              track_push;
  track_entry_t                      track_push_data;
  logic                              track_in_ready;
  logic                              track_valid;
  track_entry_t                      track_head;
  logic                              track_pop;
  logic         [ BURST_COUNT_W-1:0] burst_count;
  logic         [ TRACK_COUNT_W-1:0] track_count;
  logic                              head_burst;
  logic                              track_failed;
  logic         [   OUTSTANDING_W:0] outstanding;
  logic         [   OUTSTANDING_W:0] flush_remaining;
  logic                              flushing;
  logic                              timeout_pulse;
  logic                              timer_event_room;
  logic                              b_take_normal;
  logic                              b_unexpected;
  logic                              complete;
  logic                              tracker_in_ready;
  mem_event_t                        tracker_push_event;
  logic                              writer_in_ready;

  // ---------------------------------------------------------------------------
  // Series FSM
  // ---------------------------------------------------------------------------
  assign last_beat = series_write.valid && series_write.ready && series_write.last;
  // The tracking FIFO keeps room for this burst and a held marker
  assign may_proceed = (reject && writer_in_ready) ||
                       (!reject && burst_count < BURST_COUNT_W'(MAX_OUTSTANDING) &&
                        track_count < TRACK_COUNT_W'(TRACK_DEPTH - 1) && (fatal || !quarantined));
  assign proceed = state == STATE_DECIDE && may_proceed;

  always_comb begin
    series_write.ready = 1'b0;
    w_valid            = 1'b0;
    case (state)
      STATE_STREAM: begin
        series_write.ready = w_ready;
        w_valid            = series_write.valid;
      end
      STATE_DROP: series_write.ready = 1'b1;
      default: ;
    endcase
  end

  assign w_data = series_write.data;
  assign w_last = series_write.last;
  assign burst_valid = state == STATE_REQUEST && !fatal;
  assign burst_len = 8'd1;

  assign burst_entry.marker = 1'b0;
  assign burst_entry.beam = beam;
  assign burst_entry.slot = slot;
  assign burst_entry.block = block;
  assign burst_entry.bank = 1'b0;
  assign burst_entry.epoch = 1'b0;
  assign burst_push = (state == STATE_REQUEST && (burst_grant || fatal)) ||
                      (proceed && !reject && fatal);

  always_ff @(posedge clk) begin
    if (reset) begin
      state <= STATE_IDLE;
    end else begin
      case (state)
        STATE_IDLE: if (series_write.valid) state <= STATE_LOOKUP;
        STATE_LOOKUP: state <= STATE_MULTIPLY;
        STATE_MULTIPLY: state <= STATE_ADDRESS;
        STATE_ADDRESS: state <= STATE_DECIDE;
        STATE_DECIDE: if (proceed) state <= (reject || fatal) ? STATE_DROP : STATE_REQUEST;
        STATE_REQUEST: begin
          if (fatal) begin
            state <= STATE_DROP;
          end else if (burst_grant) begin
            state <= STATE_STREAM;
          end
        end
        STATE_STREAM, STATE_DROP: if (last_beat) state <= STATE_IDLE;
        default: state <= STATE_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    case (state)
      STATE_IDLE: begin
        beam   <= series_write.beam;
        block  <= series_write.block;
        series <= {series_write.beam, series_write.subband, series_write.trial};
      end
      STATE_LOOKUP: begin
        active        <= grant_active[beam];
        granted_block <= grant_block[beam];
        slot          <= grant_slot[beam];
      end
      STATE_MULTIPLY: begin
        product <= PRODUCT_W'(series) * PRODUCT_W'(ring_blocks);
        reject  <= !active || granted_block != block || !ring_ok;
      end
      STATE_ADDRESS: begin
        burst_address <= {subband_ring_base, 12'd0} +
                         (DRAM_ADDR_W'(product + PRODUCT_W'(slot)) << 6);
      end
      default: ;
    endcase
  end

  pmt_sync_fifo #(
      .WIDTH($bits(mem_event_t)),
      .DEPTH(2)
  ) u_writer_events (
      .clk      (clk),
      .reset    (reset),
      .in_valid (proceed && reject),
      .in_ready (writer_in_ready),
      .in_data  (make_event(1'b1, 1'b1, MEM_SERIES_REJECTED, beam, block_info(2'd0, block))),
      .out_valid(writer_event_valid),
      .out_ready(writer_event_ready),
      .out_data (writer_event_data),
      .count    ()
  );

  // ---------------------------------------------------------------------------
  // Tracking of bursts and block markers
  // ---------------------------------------------------------------------------
  // A marker enters behind every burst accepted before its sb1_done, so it
  // leaves only after all of their responses.
  assign marker_ready = !marker_held && !reset;
  assign track_push = burst_push || marker_held;
  assign track_push_data = burst_push ? burst_entry : marker_entry;

  always_ff @(posedge clk) begin
    if (reset) begin
      marker_held <= 1'b0;
    end else if (marker_valid && marker_ready) begin
      marker_held <= 1'b1;
    end else if (marker_held && !burst_push && track_in_ready) begin
      marker_held <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (marker_valid && marker_ready) begin
      marker_entry.marker <= 1'b1;
      marker_entry.beam   <= marker_token.beam;
      marker_entry.slot   <= marker_slot;
      marker_entry.block  <= marker_token.block;
      marker_entry.bank   <= marker_token.bank;
      marker_entry.epoch  <= marker_token.epoch_start;
    end
  end

  pmt_sync_fifo #(
      .WIDTH($bits(track_entry_t)),
      .DEPTH(TRACK_DEPTH)
  ) u_tracking (
      .clk      (clk),
      .reset    (reset),
      .in_valid (track_push),
      .in_ready (track_in_ready),
      .in_data  (track_push_data),
      .out_valid(track_valid),
      .out_ready(track_pop),
      .out_data (track_head),
      .count    (track_count)
  );

  assign head_burst = track_valid && !track_head.marker;
  assign flushing   = fatal || flush_remaining != '0;

  always_comb begin
    b_ready       = 1'b0;
    b_take_normal = 1'b0;
    b_unexpected  = 1'b0;
    if (quarantined) begin
      b_ready = timer_event_room;
    end else if (fatal) begin
      b_ready = 1'b1;
    end else if (outstanding == '0) begin
      b_ready      = tracker_in_ready;
      b_unexpected = b_valid;
    end else begin
      b_ready       = tracker_in_ready && head_burst && !flushing;
      b_take_normal = b_valid && b_ready;
    end
  end

  always_comb begin
    track_pop = 1'b0;
    if (track_valid && track_head.marker) begin
      track_pop = subband_ready;
    end else if (head_burst && tracker_in_ready && !b_unexpected) begin
      track_pop = flushing || b_take_normal;
    end
  end

  assign track_failed              = flushing || b_resp[1];
  assign complete                  = b_valid && b_ready && outstanding != '0;

  assign subband_valid             = track_valid && track_head.marker;
  assign subband_token.beam        = track_head.beam;
  assign subband_token.block       = track_head.block;
  assign subband_token.bank        = track_head.bank;
  assign subband_token.epoch_start = track_head.epoch;
  assign subband_slot              = track_head.slot;

  assign bad_set_valid             = track_pop && head_burst && track_failed;
  assign bad_set_beam              = track_head.beam;
  assign bad_set_slot              = track_head.slot;

  always_ff @(posedge clk) begin
    if (reset) begin
      burst_count     <= '0;
      flush_remaining <= '0;
    end else begin
      burst_count <= burst_count + BURST_COUNT_W'(burst_push) -
                     BURST_COUNT_W'(track_pop && head_burst);
      if (timeout_pulse) begin
        flush_remaining <= flush_remaining + outstanding -
                           (OUTSTANDING_W + 1)'(track_pop && head_burst && flush_remaining != '0);
      end else if (track_pop && head_burst && flush_remaining != '0 && !fatal) begin
        flush_remaining <= flush_remaining - 1'b1;
      end
    end
  end

  always_comb begin
    if (b_unexpected) begin
      tracker_push_event =
          make_event(1'b1, 1'b1, MEM_UNEXPECTED_RESPONSE, '0, {29'd0, 1'b1, AXI_ID_SERIES});
    end else begin
      tracker_push_event = make_event(
        1'b1,
        1'b1,
        MEM_SERIES_WRITE_ERROR,
        track_head.beam,
        block_info(
          flushing ? 2'd0 : b_resp, track_head.block)
      );
    end
  end

  pmt_sync_fifo #(
      .WIDTH($bits(mem_event_t)),
      .DEPTH(4)
  ) u_tracker_events (
      .clk      (clk),
      .reset    (reset),
      .in_valid (b_unexpected || bad_set_valid),
      .in_ready (tracker_in_ready),
      .in_data  (tracker_push_event),
      .out_valid(tracker_event_valid),
      .out_ready(tracker_event_ready),
      .out_data (tracker_event_data),
      .count    ()
  );

  pmt_mem_id_timer #(
      .ID(AXI_ID_SERIES)
  ) u_timer (
      .clk           (clk),
      .reset         (reset),
      .timeout_cycles(timeout_cycles),
      .fatal         (fatal),
      .issue         (state == STATE_REQUEST && burst_grant),
      .complete      (complete),
      .present       (b_present || (w_valid && w_ready)),
      .outstanding   (outstanding),
      .quarantined   (quarantined),
      .timeout_pulse (timeout_pulse),
      .fatal_pulse   (fatal_request),
      .event_room    (timer_event_room),
      .event_valid   (timer_event_valid),
      .event_ready   (timer_event_ready),
      .event_data    (timer_event_data)
  );

endmodule
