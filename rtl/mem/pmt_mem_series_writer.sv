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
    output logic       quarantined,

    // SECDED reports of the write data queue
    output logic data_corrected,
    output logic data_uncorrectable
);

  // Ports closed by reset follow it one cycle later from this flop, so that
  // no output depends on the reset input through logic
  logic reset_held;

  always_ff @(posedge clk) begin
    reset_held <= reset;
  end

  typedef enum logic [1:0] {
    COMMAND_WRITE,
    COMMAND_REJECT,
    COMMAND_MARKER
  } command_kind_t;

  // Data stage, as seen from the head of the owed-burst queue
  typedef enum logic [1:0] {
    STATE_IDLE,
    STATE_STREAM,
    STATE_DROP
  } state_t;

  typedef struct packed {
    command_kind_t          kind;
    beam_t                  beam;
    logic [RING_SLOT_W-1:0] slot;
    block_t                 block;
    logic                   bank;
    logic                   epoch;
    logic [DRAM_ADDR_W-1:0] address;
  } command_t;

  typedef struct packed {
    logic                   marker;
    beam_t                  beam;
    logic [RING_SLOT_W-1:0] slot;
    block_t                 block;
    logic                   bank;
    logic                   epoch;
  } track_entry_t;

  typedef struct packed {
    logic                   drop;
    beam_t                  beam;
    logic [RING_SLOT_W-1:0] slot;
  } owed_t;

  localparam int PRODUCT_W = SERIES_INDEX_W + RING_SLOT_W;
  localparam int unsigned COMMAND_DEPTH = 4;
  localparam int unsigned DATA_DEPTH = 8;
  localparam int unsigned OWED_DEPTH = 2;
  localparam int unsigned TRACK_DEPTH = MAX_OUTSTANDING + unsigned'(NUM_BEAMS);
  localparam int BURST_COUNT_W = $clog2(MAX_OUTSTANDING + 1);

  // Intake
  logic                               first_beat;
  logic                               header_ready;
  logic                               header_take;
  logic                               beat_take;
  logic                               marker_held;
  logic                               marker_load;
  block_token_t                       held_token;
  logic          [   RING_SLOT_W-1:0] held_slot;

  // Lookup stage
  logic                               lookup_valid;
  logic                               lookup_move;
  logic                               lookup_marker;
  beam_t                              lookup_beam;
  block_t                             lookup_block;
  logic          [SERIES_INDEX_W-1:0] lookup_series;
  logic                               lookup_active;
  block_t                             lookup_granted;
  logic          [   RING_SLOT_W-1:0] lookup_slot;
  logic                               lookup_bank;
  logic                               lookup_epoch;

  // Multiply stage
  logic                               multiply_valid;
  logic                               multiply_move;
  command_kind_t                      multiply_kind;
  beam_t                              multiply_beam;
  block_t                             multiply_block;
  logic          [   RING_SLOT_W-1:0] multiply_slot;
  logic                               multiply_bank;
  logic                               multiply_epoch;
  logic          [     PRODUCT_W-1:0] multiply_product;
  logic          [   DRAM_ADDR_W-1:0] multiply_slot_address;

  // Address stage and command queue
  logic                               address_valid;
  logic                               address_move;
  command_t                           address_command;
  logic                               command_in_ready;
  logic                               command_valid;
  command_t                           command;
  logic                               command_pop;

  // Write data and owed bursts
  logic                               data_in_ready;
  logic                               data_valid;
  logic          [   DRAM_DATA_W-1:0] data_head;
  logic                               data_error;
  logic                               data_pop;
  logic                               last_in_ready;
  logic                               last_valid;
  logic                               last_head;
  logic                               owed_push;
  owed_t                              owed_entry;
  logic                               owed_in_ready;
  logic                               owed_valid;
  owed_t                              owed_head;
  logic                               owed_pop;
  state_t                             state;
  logic                               poison_hold;
  logic                               poison_stall;
  beam_t                              poison_beam;
  logic          [   RING_SLOT_W-1:0] poison_slot;
  logic                               track_bad;

  // Issue
  logic                               issue_room;
  logic                               burst_issue;
  logic                               fatal_drop;
  logic                               reject_take;
  logic                               marker_push;
  logic                               writer_in_ready;
  mem_event_t                         reject_event;

  // Tracking
  logic                               burst_push;
  logic                               track_push;
  track_entry_t                       track_push_data;
  logic                               track_in_ready;
  logic                               track_valid;
  track_entry_t                       track_head;
  logic                               track_pop;
  logic          [ BURST_COUNT_W-1:0] burst_count;
  logic                               head_burst;
  logic                               track_failed;
  logic          [   OUTSTANDING_W:0] outstanding;
  logic          [   OUTSTANDING_W:0] flush_remaining;
  logic                               flushing;
  logic                               timeout_pulse;
  logic                               timer_event_room;
  logic                               b_take_normal;
  logic                               b_unexpected;
  logic                               complete;
  logic                               tracker_in_ready;
  mem_event_t                         tracker_push_event;

  // ---------------------------------------------------------------------------
  // Intake
  // ---------------------------------------------------------------------------
  // The grant is looked up as the first beat is taken, because sb1_done may
  // end it while the write is still in the pipeline.
  assign header_ready = !lookup_valid || lookup_move;
  assign marker_load  = marker_held && header_ready;

  always_comb begin
    series_write.ready = 1'b0;
    if (!reset_held && data_in_ready && last_in_ready) begin
      series_write.ready = first_beat ? header_ready && !marker_held && (fatal || !quarantined) :
                                        1'b1;
    end
  end

  assign beat_take   = series_write.valid && series_write.ready;
  assign header_take = beat_take && first_beat;

  always_ff @(posedge clk) begin
    if (reset) begin
      first_beat <= 1'b1;
    end else if (beat_take) begin
      first_beat <= series_write.last;
    end
  end

  // Marker holding register
  assign marker_ready = !marker_held && !reset_held;

  always_ff @(posedge clk) begin
    if (reset) begin
      marker_held <= 1'b0;
    end else if (marker_valid && marker_ready) begin
      marker_held <= 1'b1;
    end else if (marker_load) begin
      marker_held <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (marker_valid && marker_ready) begin
      held_token <= marker_token;
      held_slot  <= marker_slot;
    end
  end

  // ---------------------------------------------------------------------------
  // Lookup stage
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (reset) begin
      lookup_valid <= 1'b0;
    end else if (header_ready) begin
      lookup_valid <= marker_load || header_take;
    end
  end

  always_ff @(posedge clk) begin
    if (marker_load) begin
      lookup_marker <= 1'b1;
      lookup_beam   <= held_token.beam;
      lookup_block  <= held_token.block;
      lookup_slot   <= held_slot;
      lookup_bank   <= held_token.bank;
      lookup_epoch  <= held_token.epoch_start;
    end else if (header_take) begin
      lookup_marker  <= 1'b0;
      lookup_beam    <= series_write.beam;
      lookup_block   <= series_write.block;
      lookup_series  <= {series_write.beam, series_write.subband, series_write.trial};
      lookup_active  <= grant_active[series_write.beam];
      lookup_granted <= grant_block[series_write.beam];
      lookup_slot    <= grant_slot[series_write.beam];
      lookup_bank    <= 1'b0;
      lookup_epoch   <= 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // Multiply stage
  // ---------------------------------------------------------------------------
  assign lookup_move = lookup_valid && (!multiply_valid || multiply_move);

  always_ff @(posedge clk) begin
    if (reset) begin
      multiply_valid <= 1'b0;
    end else if (!multiply_valid || multiply_move) begin
      multiply_valid <= lookup_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (lookup_move) begin
      if (lookup_marker) begin
        multiply_kind <= COMMAND_MARKER;
      end else if (!lookup_active || lookup_granted != lookup_block || !ring_ok) begin
        multiply_kind <= COMMAND_REJECT;
      end else begin
        multiply_kind <= COMMAND_WRITE;
      end
      multiply_beam         <= lookup_beam;
      multiply_block        <= lookup_block;
      multiply_slot         <= lookup_slot;
      multiply_bank         <= lookup_bank;
      multiply_epoch        <= lookup_epoch;
      multiply_product      <= PRODUCT_W'(lookup_series) * PRODUCT_W'(ring_blocks);
      multiply_slot_address <= {subband_ring_base, 12'd0} + (DRAM_ADDR_W'(lookup_slot) << 6);
    end
  end

  // ---------------------------------------------------------------------------
  // Address stage
  // ---------------------------------------------------------------------------
  assign multiply_move = multiply_valid && (!address_valid || address_move);
  assign address_move  = address_valid && command_in_ready;

  always_ff @(posedge clk) begin
    if (reset) begin
      address_valid <= 1'b0;
    end else if (!address_valid || address_move) begin
      address_valid <= multiply_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (multiply_move) begin
      address_command.kind    <= multiply_kind;
      address_command.beam    <= multiply_beam;
      address_command.slot    <= multiply_slot;
      address_command.block   <= multiply_block;
      address_command.bank    <= multiply_bank;
      address_command.epoch   <= multiply_epoch;
      address_command.address <= multiply_slot_address + (DRAM_ADDR_W'(multiply_product) << 6);
    end
  end

  pmt_sync_fifo #(
      .WIDTH($bits(command_t)),
      .DEPTH(COMMAND_DEPTH)
  ) u_commands (
      .clk      (clk),
      .reset    (reset),
      .in_valid (address_valid),
      .in_ready (command_in_ready),
      .in_data  (address_command),
      .out_valid(command_valid),
      .out_ready(command_pop),
      .out_data (command),
      // Room is checked by in_ready
      .count    ()
  );

  // ---------------------------------------------------------------------------
  // Issue
  // ---------------------------------------------------------------------------
  // A burst, a failed burst in the fatal state and a marker each take one
  // tracking entry, so at most one enters per cycle.
  assign issue_room = burst_count < BURST_COUNT_W'(MAX_OUTSTANDING) && track_in_ready &&
                      owed_in_ready;

  assign burst_valid = command_valid && command.kind == COMMAND_WRITE && !fatal && !quarantined &&
                       issue_room;
  assign burst_address = command.address;
  assign burst_len = 8'd1;
  assign burst_issue = burst_valid && burst_grant;
  assign fatal_drop = command_valid && command.kind == COMMAND_WRITE && fatal && issue_room;
  assign reject_take = command_valid && command.kind == COMMAND_REJECT && writer_in_ready &&
                       owed_in_ready;
  assign marker_push = command_valid && command.kind == COMMAND_MARKER && track_in_ready;
  assign command_pop = burst_issue || fatal_drop || reject_take || marker_push;

  assign owed_push = burst_issue || fatal_drop || reject_take;
  assign owed_entry.drop = !burst_issue;
  assign owed_entry.beam = command.beam;
  assign owed_entry.slot = command.slot;

  assign reject_event = make_event(
      1'b1, 1'b1, MEM_SERIES_REJECTED, command.beam, block_info(2'd0, command.block)
  );

  pmt_sync_fifo #(
      .WIDTH($bits(mem_event_t)),
      .DEPTH(2)
  ) u_writer_events (
      .clk      (clk),
      .reset    (reset),
      .in_valid (reject_take),
      .in_ready (writer_in_ready),
      .in_data  (reject_event),
      .out_valid(writer_event_valid),
      .out_ready(writer_event_ready),
      .out_data (writer_event_data),
      // Room is checked by in_ready
      .count    ()
  );

  // ---------------------------------------------------------------------------
  // Write data
  // ---------------------------------------------------------------------------
  // Every burst that left the command queue owes its beats, which are sent on
  // W when issued and dropped otherwise.
  // Four granules keep the encoder short enough for data straight from the port
  pmt_ecc_fifo #(
      .WIDTH   (DRAM_DATA_W),
      .DEPTH   (DATA_DEPTH),
      .GRANULES(4)
  ) u_data (
      .clk          (clk),
      .reset        (reset),
      .in_valid     (beat_take),
      .in_ready     (data_in_ready),
      .in_data      (series_write.data),
      .out_valid    (data_valid),
      .out_ready    (data_pop),
      .out_data     (data_head),
      .out_error    (data_error),
      // Room is checked by in_ready
      .count        (),
      .corrected    (data_corrected),
      .uncorrectable(data_uncorrectable)
  );

  // The last flags keep the beats in step with the bursts, so they stay in
  // flops beside the data
  pmt_sync_fifo #(
      .WIDTH(1),
      .DEPTH(DATA_DEPTH)
  ) u_data_last (
      .clk      (clk),
      .reset    (reset),
      .in_valid (beat_take),
      .in_ready (last_in_ready),
      .in_data  (series_write.last),
      .out_valid(last_valid),
      .out_ready(data_pop),
      .out_data (last_head),
      // Room is checked by in_ready
      .count    ()
  );

  pmt_sync_fifo #(
      .WIDTH($bits(owed_t)),
      .DEPTH(OWED_DEPTH)
  ) u_owed (
      .clk      (clk),
      .reset    (reset),
      .in_valid (owed_push),
      .in_ready (owed_in_ready),
      .in_data  (owed_entry),
      .out_valid(owed_valid),
      .out_ready(owed_pop),
      .out_data (owed_head),
      // Room is checked by in_ready
      .count    ()
  );

  always_comb begin
    if (!owed_valid) begin
      state = STATE_IDLE;
    end else if (owed_head.drop) begin
      state = STATE_DROP;
    end else begin
      state = STATE_STREAM;
    end
  end

  // A beat that fails its check is still sent, so the burst stays whole, and
  // its slot is marked bad. A second such beat waits until the first mark is
  // out.
  assign poison_stall = poison_hold && data_error;
  assign w_valid = state == STATE_STREAM && data_valid && last_valid && !poison_stall;
  assign w_data = data_head;
  assign w_last = last_head;
  assign data_pop = data_valid && last_valid && !poison_stall &&
                    (state == STATE_DROP || (state == STATE_STREAM && w_ready));
  assign owed_pop = data_pop && last_head;

  always_ff @(posedge clk) begin
    if (reset) begin
      poison_hold <= 1'b0;
    end else if (data_pop && data_error && state == STATE_STREAM) begin
      poison_hold <= 1'b1;
    end else if (!track_bad) begin
      poison_hold <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (data_pop && data_error && state == STATE_STREAM) begin
      poison_beam <= owed_head.beam;
      poison_slot <= owed_head.slot;
    end
  end

  // ---------------------------------------------------------------------------
  // Tracking of bursts and block markers
  // ---------------------------------------------------------------------------
  // A marker leaves the command queue behind every burst accepted before its
  // sb1_done, so it leaves tracking only after all of their responses.
  assign burst_push = burst_issue || fatal_drop;
  assign track_push = burst_push || marker_push;
  assign track_push_data.marker = command.kind == COMMAND_MARKER;
  assign track_push_data.beam = command.beam;
  assign track_push_data.slot = command.slot;
  assign track_push_data.block = command.block;
  assign track_push_data.bank = command.bank;
  assign track_push_data.epoch = command.epoch;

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
      // Room is checked by in_ready
      .count    ()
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

  // A failed response takes the bad-slot port first
  assign track_bad                 = track_pop && head_burst && track_failed;
  assign bad_set_valid             = track_bad || poison_hold;
  assign bad_set_beam              = track_bad ? track_head.beam : poison_beam;
  assign bad_set_slot              = track_bad ? track_head.slot : poison_slot;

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
      .in_valid (b_unexpected || track_bad),
      .in_ready (tracker_in_ready),
      .in_data  (tracker_push_event),
      .out_valid(tracker_event_valid),
      .out_ready(tracker_event_ready),
      .out_data (tracker_event_data),
      // Room is checked by in_ready
      .count    ()
  );

  pmt_mem_id_timer #(
      .ID(AXI_ID_SERIES)
  ) u_timer (
      .clk           (clk),
      .reset         (reset),
      .timeout_cycles(timeout_cycles),
      .fatal         (fatal),
      .issue         (burst_issue),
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
