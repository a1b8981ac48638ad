// =============================================================================
// pmt_mem_input_writer.sv : spectra into the input ring
// =============================================================================

// Occupancy outputs of the FIFOs that need none are left open
/* verilator lint_off PINCONNECTEMPTY */

module pmt_mem_input_writer
  import pmt_pkg::*;
  import pmt_mem_pkg::*;
(
    input logic                    clk,
    input logic                    reset,
    input logic [DRAM_ADDR_W-1:12] input_ring_base,
    input logic [            15:0] timeout_cycles,
    input logic                    fatal,

    pmt_spectrum_if.sink spectrum,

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

    // Pacing against stage 1
    input  logic                             stage1_done_valid,
    input  beam_t                            stage1_done_beam,
    output logic                             readable_valid,
    input  logic                             readable_ready,
    output block_token_t                     readable_token,
    output logic          [INPUT_SLOT_W-1:0] readable_slot,
    output sample_index_t                    readable_first,

    // Ring state per beam
    output logic   [INPUT_RING_BLOCKS-1:0] bad_slots    [NUM_BEAMS],
    output logic                           write_started[NUM_BEAMS],
    output block_t                         write_block  [NUM_BEAMS],
    output logic   [     INPUT_SLOT_W-1:0] write_slot   [NUM_BEAMS],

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
    STATE_DECIDE,
    STATE_REQUEST,
    STATE_STREAM,
    STATE_DROP
  } state_t;

  typedef struct packed {
    beam_t                   beam;
    logic [INPUT_SLOT_W-1:0] slot;
    block_t                  block;
    logic                    complete;
    logic                    bank;
    logic                    epoch;
    sample_index_t           first;
  } track_entry_t;

  localparam int TRACK_COUNT_W = $clog2(MAX_OUTSTANDING + 1);
  localparam int EVENT_COUNT_W = 3;

  state_t                            state;

  // Spectrum header
  beam_t                             beam;
  seq_t                              seq;
  logic                              epoch_flag;
  logic                              bank;

  // Beam state read in LOOKUP
  logic                              beam_started;
  logic          [ INPUT_SLOT_W-1:0] beam_slot;
  logic                              beam_full;
  seq_t                              beam_expect;
  logic                              beam_block_epoch;
  sample_index_t                     beam_block_first;
  logic                              beam_block_bank;

  // Decision
  logic                              sequence_error;
  logic                              new_epoch;
  logic                              new_block;
  logic                              advance_slot;
  logic                              takes_slot;
  logic                              may_proceed;
  logic                              proceed;
  logic          [ INPUT_SLOT_W-1:0] new_slot;
  track_entry_t                      entry;

  // Per-beam state
  logic                              block_full         [NUM_BEAMS];
  seq_t                              expect_seq         [NUM_BEAMS];
  logic                              block_epoch        [NUM_BEAMS];
  sample_index_t                     block_first        [NUM_BEAMS];
  logic                              block_bank         [NUM_BEAMS];
  logic          [    PENDING_W-1:0] pending1           [NUM_BEAMS];

  // Tracking
  logic                              track_push;
  logic                              track_valid;
  track_entry_t                      track_head;
  logic                              track_pop;
  logic          [TRACK_COUNT_W-1:0] track_count;
  logic                              track_failed;
  logic          [  OUTSTANDING_W:0] outstanding;
  logic          [  OUTSTANDING_W:0] flush_remaining;
  logic                              flushing;
  logic                              timeout_pulse;
  logic                              timer_event_room;
  logic                              b_take_normal;
  logic                              b_unexpected;
  logic                              complete;
  logic                              tracker_in_ready;
  mem_event_t                        tracker_push_event;

  // Spectrum events
  logic                              last_beat;

  // Spectrum port stage
  typedef struct packed {
    beam_t                  beam;
    seq_t                   seq;
    logic                   epoch_start;
    logic                   bank;
    logic                   last;
    logic                   invalid;
    logic [DRAM_DATA_W-1:0] data;
  } spectrum_beat_t;

  spectrum_beat_t port_beat;
  spectrum_beat_t beat;
  logic           beat_valid;
  logic           beat_ready;

  // Write data stage
  typedef struct packed {
    logic                   last;
    logic [DRAM_DATA_W-1:0] data;
  } w_beat_t;

  w_beat_t                        stream_beat;
  w_beat_t                        w_beat;
  logic                           stream_ready;
  logic                           writer_push;
  mem_event_t                     writer_push_event;
  logic       [EVENT_COUNT_W-1:0] writer_event_count;
  logic                           writer_in_ready;
  logic       [              1:0] pending_events;
  logic                           spectrum_invalid;

  // ---------------------------------------------------------------------------
  // Decision
  // ---------------------------------------------------------------------------
  assign sequence_error = beam_started && !epoch_flag && seq != beam_expect;
  assign new_epoch = !beam_started || epoch_flag || sequence_error;
  assign new_block = new_epoch || seq[SAMPLE_INDEX_W-1:0] == '0;
  assign advance_slot = new_block && beam_started && beam_full;
  assign takes_slot = advance_slot || !beam_started;
  assign new_slot = advance_slot ? beam_slot + 1'b1 : beam_slot;

  // Two blocks ahead of stage 1 at most, so stage 1 keeps five of history
  assign may_proceed = !(advance_slot && pending1[beam] > PENDING_W'(INPUT_LEAD_BLOCKS)) &&
                       track_count < TRACK_COUNT_W'(MAX_OUTSTANDING) && (fatal || !quarantined) &&
                       writer_event_count <= EVENT_COUNT_W'(1'b1) && pending_events == '0;
  assign proceed = state == STATE_DECIDE && may_proceed;

  always_comb begin
    entry.beam     = beam;
    entry.slot     = new_slot;
    entry.block    = block_t'(seq >> SAMPLE_INDEX_W);
    entry.complete = seq[SAMPLE_INDEX_W-1:0] == '1;
    entry.bank     = new_block ? bank : beam_block_bank;
    entry.epoch    = new_block ? new_epoch : beam_block_epoch;
    entry.first    = new_block ? (new_epoch ? seq[SAMPLE_INDEX_W-1:0] : '0) : beam_block_first;
  end

  // ---------------------------------------------------------------------------
  // Spectrum FSM
  // ---------------------------------------------------------------------------
  track_entry_t held_entry;

  // Port stage, so that spectrum.ready comes from a flop and every spectrum
  // input meets one gate before its flop
  assign port_beat.beam        = spectrum.beam;
  assign port_beat.seq         = spectrum.seq;
  assign port_beat.epoch_start = spectrum.epoch_start;
  assign port_beat.bank        = spectrum.bank;
  assign port_beat.last        = spectrum.last;
  assign port_beat.invalid     = spectrum.invalid;
  assign port_beat.data        = spectrum.data;

  pmt_input_stage #(
      .WIDTH($bits(spectrum_beat_t))
  ) u_port_stage (
      .clk      (clk),
      .reset    (reset),
      .in_valid (spectrum.valid),
      .in_ready (spectrum.ready),
      .in_data  (port_beat),
      .out_valid(beat_valid),
      .out_ready(beat_ready),
      .out_data (beat)
  );

  assign last_beat = beat_valid && beat_ready && beat.last;

  always_comb begin
    beat_ready = 1'b0;
    case (state)
      STATE_STREAM: beat_ready = stream_ready;
      STATE_DROP: beat_ready = 1'b1;
      default: ;
    endcase
  end

  // Beats pass a two-entry stage on their way to W, so that neither wready
  // nor the spectrum stream reaches the other port in the same cycle
  assign stream_beat.last = beat.last;
  assign stream_beat.data = beat.data;

  pmt_sync_fifo #(
      .WIDTH($bits(w_beat_t)),
      .DEPTH(2)
  ) u_w_stage (
      .clk      (clk),
      .reset    (reset),
      .in_valid (state == STATE_STREAM && beat_valid),
      .in_ready (stream_ready),
      .in_data  (stream_beat),
      .out_valid(w_valid),
      .out_ready(w_ready),
      .out_data (w_beat),
      // Room is checked by in_ready
      .count    ()
  );

  assign w_data = w_beat.data;
  assign w_last = w_beat.last;
  assign burst_valid = state == STATE_REQUEST && !fatal && !quarantined;
  assign burst_len = 8'(SPECTRUM_BEATS - 1);
  assign burst_address = {input_ring_base, 12'd0} +
                         DRAM_ADDR_W'({held_entry.beam, held_entry.slot, seq[SAMPLE_INDEX_W-1:0],
                                       CHANNEL_W'(0)});

  assign track_push = (state == STATE_REQUEST && (burst_grant || fatal)) || (proceed && fatal);

  always_ff @(posedge clk) begin
    if (reset) begin
      state <= STATE_IDLE;
    end else begin
      case (state)
        STATE_IDLE: if (beat_valid) state <= STATE_LOOKUP;
        STATE_LOOKUP: state <= STATE_DECIDE;
        STATE_DECIDE: if (proceed) state <= fatal ? STATE_DROP : STATE_REQUEST;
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
    if (state == STATE_IDLE) begin
      beam       <= beat.beam;
      seq        <= beat.seq;
      epoch_flag <= beat.epoch_start;
      bank       <= beat.bank;
    end
    if (state == STATE_LOOKUP) begin
      beam_started     <= write_started[beam];
      beam_slot        <= write_slot[beam];
      beam_full        <= block_full[beam];
      beam_expect      <= expect_seq[beam];
      beam_block_epoch <= block_epoch[beam];
      beam_block_first <= block_first[beam];
      beam_block_bank  <= block_bank[beam];
    end
    if (proceed) begin
      held_entry <= entry;
    end
  end

  // ---------------------------------------------------------------------------
  // Per-beam ring state
  // ---------------------------------------------------------------------------
  assign spectrum_invalid = last_beat && beat.invalid;

  for (genvar index = 0; index < NUM_BEAMS; index++) begin : g_beam
    logic decide_here;
    logic done_here;

    assign decide_here = proceed && beam == beam_t'(index);
    assign done_here   = stage1_done_valid && stage1_done_beam == beam_t'(index);

    always_ff @(posedge clk) begin
      if (reset) begin
        write_started[index] <= 1'b0;
        write_slot[index]    <= '0;
        block_full[index]    <= 1'b0;
        pending1[index]      <= '0;
        bad_slots[index]     <= '0;
      end else begin
        if (decide_here) begin
          write_started[index] <= 1'b1;
          write_slot[index]    <= new_slot;
          block_full[index]    <= entry.complete;
        end
        pending1[index] <= pending1[index] + PENDING_W'(decide_here && takes_slot) -
                           PENDING_W'(done_here);

        // A failed write or invalid spectrum wins over the clear of a new block
        for (int slot = 0; slot < INPUT_RING_BLOCKS; slot++) begin
          if ((track_pop && track_failed && track_head.beam == beam_t'(index) &&
               track_head.slot == INPUT_SLOT_W'(unsigned'(slot))) ||
              (spectrum_invalid && held_entry.beam == beam_t'(index) &&
               held_entry.slot == INPUT_SLOT_W'(unsigned'(slot)))) begin
            bad_slots[index][slot] <= 1'b1;
          end else if (decide_here && new_block && new_slot == INPUT_SLOT_W'(unsigned'(slot))) begin
            bad_slots[index][slot] <= 1'b0;
          end
        end
      end
    end

    always_ff @(posedge clk) begin
      if (decide_here) begin
        write_block[index] <= entry.block;
        expect_seq[index]  <= seq + 1'b1;
        block_epoch[index] <= entry.epoch;
        block_first[index] <= entry.first;
        block_bank[index]  <= entry.bank;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Spectrum events
  // ---------------------------------------------------------------------------
  // Bit 0 SPECTRA and bit 1 INVALID_SPECTRA go out after the last beat
  always_ff @(posedge clk) begin
    if (reset) begin
      pending_events <= '0;
    end else if (last_beat) begin
      pending_events <= {beat.invalid, 1'b1};
    end else if (writer_in_ready && !(proceed && sequence_error)) begin
      if (pending_events[0]) begin
        pending_events[0] <= 1'b0;
      end else begin
        pending_events[1] <= 1'b0;
      end
    end
  end

  always_comb begin
    writer_push       = 1'b0;
    writer_push_event = make_event(1'b1, 1'b1, MEM_SEQUENCE_ERROR, beam, seq);
    if (proceed && sequence_error) begin
      writer_push = 1'b1;
    end else if (pending_events[0]) begin
      writer_push       = 1'b1;
      writer_push_event = make_event(1'b1, 1'b0, MEM_SPECTRA, held_entry.beam, 32'd0);
    end else if (pending_events[1]) begin
      writer_push       = 1'b1;
      writer_push_event = make_event(1'b1, 1'b0, MEM_INVALID_SPECTRA, held_entry.beam, 32'd0);
    end
  end

  pmt_sync_fifo #(
      .WIDTH($bits(mem_event_t)),
      .DEPTH(4)
  ) u_writer_events (
      .clk      (clk),
      .reset    (reset),
      .in_valid (writer_push),
      .in_ready (writer_in_ready),
      .in_data  (writer_push_event),
      .out_valid(writer_event_valid),
      .out_ready(writer_event_ready),
      .out_data (writer_event_data),
      .count    (writer_event_count)
  );

  // ---------------------------------------------------------------------------
  // Write tracking
  // ---------------------------------------------------------------------------
  pmt_sync_fifo #(
      .WIDTH($bits(track_entry_t)),
      .DEPTH(MAX_OUTSTANDING)
  ) u_tracking (
      .clk      (clk),
      .reset    (reset),
      .in_valid (track_push),
      // Issue waits for track_count below MAX_OUTSTANDING
      .in_ready (),
      .in_data  ((state == STATE_DECIDE) ? entry : held_entry),
      .out_valid(track_valid),
      .out_ready(track_pop),
      .out_data (track_head),
      .count    (track_count)
  );

  assign flushing = fatal || flush_remaining != '0;

  // Responses of failed bursts are late and counted in by the timer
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
      b_ready       = tracker_in_ready && readable_ready && !flushing;
      b_take_normal = b_valid && b_ready;
    end
  end

  assign track_pop    = track_valid && tracker_in_ready && readable_ready && !b_unexpected &&
                        (flushing || b_take_normal);
  assign track_failed = flushing || b_resp[1];
  assign complete = b_valid && b_ready && outstanding != '0;

  assign readable_valid = track_pop && track_head.complete;
  assign readable_token.beam = track_head.beam;
  assign readable_token.block = track_head.block;
  assign readable_token.bank = track_head.bank;
  assign readable_token.epoch_start = track_head.epoch;
  assign readable_slot = track_head.slot;
  assign readable_first = track_head.first;

  always_ff @(posedge clk) begin
    if (reset) begin
      flush_remaining <= '0;
    end else if (timeout_pulse) begin
      flush_remaining <= flush_remaining + outstanding -
                         (OUTSTANDING_W + 1)'(track_pop && flush_remaining != '0);
    end else if (track_pop && flush_remaining != '0 && !fatal) begin
      flush_remaining <= flush_remaining - 1'b1;
    end
  end

  always_comb begin
    if (b_unexpected) begin
      tracker_push_event =
          make_event(1'b1, 1'b1, MEM_UNEXPECTED_RESPONSE, '0, {29'd0, 1'b1, AXI_ID_INPUT});
    end else begin
      tracker_push_event = make_event(
        1'b1,
        1'b1,
        MEM_INPUT_WRITE_ERROR,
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
      .in_valid (b_unexpected || (track_pop && track_failed)),
      .in_ready (tracker_in_ready),
      .in_data  (tracker_push_event),
      .out_valid(tracker_event_valid),
      .out_ready(tracker_event_ready),
      .out_data (tracker_event_data),
      // Room is checked by in_ready
      .count    ()
  );

  pmt_mem_id_timer #(
      .ID(AXI_ID_INPUT)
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
