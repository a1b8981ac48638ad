// =============================================================================
// pmt_mem_read_port.sv : AR queue and in-order responses of one read ID
// =============================================================================

// Occupancy outputs of the FIFOs that need none are left open
/* verilator lint_off PINCONNECTEMPTY */

module pmt_mem_read_port
  import pmt_pkg::*;
  import pmt_mem_pkg::*;
#(
    parameter logic [            1:0] ID           = AXI_ID_TILE,
    parameter logic [            7:0] ERROR_CODE   = MEM_TILE_READ_ERROR,
    parameter logic [DRAM_DATA_W-1:0] FLAGGED_BEAT = '0,
    parameter logic [DRAM_DATA_W-1:0] INVALID_BEAT = '0,
    parameter int                     TAG_W        = 8
) (
    input logic        clk,
    input logic        reset,
    input logic [15:0] timeout_cycles,
    input logic        fatal,

    // Classified segments in request order
    input  logic                             entry_valid,
    output logic                             entry_ready,
    input  response_kind_t                   entry_kind,
    input  logic           [            2:0] entry_beats,
    input  logic                             entry_last,
    input  logic           [      TAG_W-1:0] entry_tag,
    input  beam_t                            entry_beam,
    input  block_t                           entry_block,
    input  logic           [DRAM_ADDR_W-1:0] entry_address,

    // Read address, taken by the AR arbiter
    output logic                   ar_valid,
    input  logic                   ar_take,
    output logic [DRAM_ADDR_W-1:0] ar_address,
    output logic [            7:0] ar_len,

    // Read data of this ID
    input  logic                   r_valid,
    output logic                   r_ready,
    input  logic [DRAM_DATA_W-1:0] r_data,
    input  logic [            1:0] r_resp,
    input  logic                   r_last,
    input  logic                   r_present,

    // Client responses
    output logic                   rsp_valid,
    output logic                   rsp_last,
    output logic                   rsp_invalid,
    output logic [      TAG_W-1:0] rsp_tag,
    output logic [DRAM_DATA_W-1:0] rsp_data,

    // Events
    output logic       event_valid,
    input  logic       event_ready,
    output mem_event_t event_data,
    output logic       timer_event_valid,
    input  logic       timer_event_ready,
    output mem_event_t timer_event_data,
    output logic       fatal_request,
    output logic       quarantined,

    // SECDED reports of the queues: responses in bit 0, addresses in bit 1
    output logic [1:0] queue_corrected,
    output logic [1:0] queue_uncorrectable
);

  // The fields that keep the queue in step with the R channel and route the
  // beats stay in flops, and the beam and block of the log go to the RAM
  typedef struct packed {
    response_kind_t   kind;
    logic [2:0]       beats;
    logic             last;
    logic [TAG_W-1:0] tag;
  } response_entry_t;

  typedef struct packed {
    beam_t  beam;
    block_t block;
  } location_entry_t;

  typedef struct packed {
    logic [DRAM_ADDR_W-1:0] address;
    logic [7:0]             len;
  } address_entry_t;

  localparam int EVENT_DEPTH = 4;

  response_entry_t                   push_response;
  response_entry_t                   head;
  logic                              head_valid;
  logic                              head_pop;
  logic                              response_in_ready;
  location_entry_t                   push_location;
  location_entry_t                   location;
  logic                              location_valid;
  logic                              control_valid;
  logic                              location_in_ready;
  address_entry_t                    push_address;
  address_entry_t                    address_head;
  logic                              address_error;
  logic                              address_in_ready;
  logic                              address_valid;
  logic                              address_pop;
  logic                              response_push;

  logic            [OUTSTANDING_W:0] outstanding;
  logic                              timeout_pulse;
  logic                              timer_event_room;
  logic                              issue;
  logic                              complete;

  logic            [            1:0] beat_index;
  logic            [            1:0] error_response;
  logic            [OUTSTANDING_W:0] flush_remaining;
  logic                              flushing;
  logic                              final_beat;
  logic                              is_dram;
  logic                              emit;
  logic                              emit_invalid;
  logic                              beat_error;
  logic                              take_beat;
  logic                              burst_failed;
  logic                              error_push;
  logic                              unexpected_push;
  logic                              event_in_ready;
  mem_event_t                        push_event;
  logic                              r_handshake;
  logic                              poisoned;

  // ---------------------------------------------------------------------------
  // Queues
  // ---------------------------------------------------------------------------
  assign push_response.kind   = entry_kind;
  assign push_response.beats  = entry_beats;
  assign push_response.last   = entry_last;
  assign push_response.tag    = entry_tag;
  assign push_location.beam   = entry_beam;
  assign push_location.block  = entry_block;
  assign push_address.address = entry_address;
  assign push_address.len     = 8'(entry_beats - 3'd1);

  assign entry_ready          = response_in_ready && location_in_ready && address_in_ready;
  assign response_push        = entry_valid && entry_ready;

  pmt_sync_fifo #(
      .WIDTH($bits(response_entry_t)),
      .DEPTH(READ_QUEUE_DEPTH)
  ) u_responses (
      .clk      (clk),
      .reset    (reset),
      .in_valid (response_push),
      .in_ready (response_in_ready),
      .in_data  (push_response),
      .out_valid(control_valid),
      .out_ready(head_pop),
      .out_data (head),
      // Room is checked by in_ready
      .count    ()
  );

  // Both queues take and give the same entries in the same cycles
  assign head_valid = control_valid && location_valid;

  // A double-bit error here only changes the beam and block of the log
  // entry of a failed burst, because nothing else reads them
  pmt_ecc_fifo #(
      .WIDTH($bits(location_entry_t)),
      .DEPTH(READ_QUEUE_DEPTH)
  ) u_locations (
      .clk          (clk),
      .reset        (reset),
      .in_valid     (response_push),
      .in_ready     (location_in_ready),
      .in_data      (push_location),
      .out_valid    (location_valid),
      .out_ready    (head_pop),
      .out_data     (location),
      // Only the log fields are stored, so the entry goes on as it reads
      .out_error    (),
      // Room is checked by in_ready
      .count        (),
      .corrected    (queue_corrected[0]),
      .uncorrectable(queue_uncorrectable[0])
  );

  pmt_ecc_fifo #(
      .WIDTH($bits(address_entry_t)),
      .DEPTH(READ_QUEUE_DEPTH)
  ) u_addresses (
      .clk          (clk),
      .reset        (reset),
      .in_valid     (response_push && entry_kind == KIND_DRAM),
      .in_ready     (address_in_ready),
      .in_data      (push_address),
      .out_valid    (address_valid),
      .out_ready    (address_pop),
      .out_data     (address_head),
      .out_error    (address_error),
      // Room is checked by in_ready
      .count        (),
      .corrected    (queue_corrected[1]),
      .uncorrectable(queue_uncorrectable[1])
  );

  // ---------------------------------------------------------------------------
  // Read address issue
  // ---------------------------------------------------------------------------
  // After a fatal timeout the queue drains without issue and the sequencer
  // answers every DRAM entry invalid.
  assign ar_valid    = address_valid && !address_error && !fatal && !quarantined &&
                       outstanding < (OUTSTANDING_W + 1)'(MAX_OUTSTANDING);
  assign ar_address = address_head.address;
  assign ar_len = address_head.len;
  assign address_pop = (ar_valid && ar_take) || (address_valid && fatal) || (poisoned && head_pop);
  assign issue = ar_valid && ar_take;

  // ---------------------------------------------------------------------------
  // Timeout and quarantine
  // ---------------------------------------------------------------------------
  assign r_handshake = r_valid && r_ready;
  assign complete = r_handshake && r_last && outstanding != '0;

  pmt_mem_id_timer #(
      .ID(ID)
  ) u_timer (
      .clk           (clk),
      .reset         (reset),
      .timeout_cycles(timeout_cycles),
      .fatal         (fatal),
      .issue         (issue),
      .complete      (complete),
      .present       (r_present || r_valid),
      .outstanding   (outstanding),
      .quarantined   (quarantined),
      .timeout_pulse (timeout_pulse),
      .fatal_pulse   (fatal_request),
      .event_room    (timer_event_room),
      .event_valid   (timer_event_valid),
      .event_ready   (timer_event_ready),
      .event_data    (timer_event_data)
  );

  // ---------------------------------------------------------------------------
  // Response sequencer
  // ---------------------------------------------------------------------------
  assign is_dram = head.kind == KIND_DRAM;
  assign flushing = fatal || flush_remaining != '0;

  // An address with a double-bit error is never issued. Once every burst
  // before it has completed, the first DRAM entry is the one it belongs to,
  // and that entry is answered invalid without R beats.
  assign poisoned = head_valid && is_dram && address_valid && address_error &&
                    outstanding == '0 && !flushing && !quarantined;
  assign final_beat = {1'b0, beat_index} == head.beats - 3'd1;
  assign beat_error = r_resp[1];

  // A DRAM entry takes a beat from the R stage unless it is being flushed
  assign take_beat = head_valid && is_dram && !flushing && !quarantined && !poisoned &&
                     r_valid && event_in_ready;

  always_comb begin
    emit = 1'b0;
    if (head_valid) begin
      if (!is_dram) begin
        emit = 1'b1;
      end else if (flushing || poisoned) begin
        emit = event_in_ready;
      end else begin
        emit = take_beat;
      end
    end
  end

  assign emit_invalid = head.kind == KIND_INVALID || (is_dram && (flushing || poisoned || beat_error));
  assign head_pop = emit && final_beat;
  assign burst_failed = is_dram && (flushing || poisoned || beat_error || error_response != 2'd0);
  assign error_push = head_pop && burst_failed;

  // Late beats are dropped, and a beat with nothing outstanding is unexpected
  always_comb begin
    r_ready         = 1'b0;
    unexpected_push = 1'b0;
    if (quarantined) begin
      r_ready = timer_event_room;
    end else if (fatal) begin
      r_ready = 1'b1;
    end else if (outstanding == '0) begin
      r_ready         = event_in_ready && !error_push;
      unexpected_push = r_valid && r_ready;
    end else begin
      r_ready = take_beat;
    end
  end

  always_ff @(posedge clk) begin
    if (reset) begin
      beat_index      <= '0;
      error_response  <= '0;
      flush_remaining <= '0;
      rsp_valid       <= 1'b0;
      rsp_last        <= 1'b0;
      rsp_invalid     <= 1'b0;
      rsp_tag         <= '0;
    end else begin
      rsp_valid <= emit;
      if (emit) begin
        rsp_last    <= head.last && final_beat;
        rsp_invalid <= emit_invalid;
        rsp_tag     <= head.tag;
        beat_index  <= final_beat ? 2'd0 : beat_index + 2'd1;
        if (final_beat) begin
          error_response <= 2'd0;
        end else if (take_beat && beat_error && error_response == 2'd0) begin
          error_response <= r_resp;
        end
      end

      if (timeout_pulse) begin
        flush_remaining <= flush_remaining + outstanding -
                           (OUTSTANDING_W + 1)'(head_pop && is_dram && flushing && !fatal);
      end else if (head_pop && is_dram && flushing && !fatal) begin
        flush_remaining <= flush_remaining - 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (emit) begin
      if (head.kind == KIND_FLAGGED) begin
        rsp_data <= FLAGGED_BEAT;
      end else if (emit_invalid) begin
        rsp_data <= INVALID_BEAT;
      end else begin
        rsp_data <= r_data;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Events
  // ---------------------------------------------------------------------------
  always_comb begin
    if (error_push) begin
      push_event = make_event(
        1'b1,
        1'b1,
        ERROR_CODE,
        location.beam,
        block_info(
          (error_response != 2'd0) ? error_response : ((take_beat && beat_error) ? r_resp : 2'd0),
          location.block)
      );
    end else begin
      push_event = make_event(1'b1, 1'b1, MEM_UNEXPECTED_RESPONSE, '0, {30'd0, ID});
    end
  end

  pmt_sync_fifo #(
      .WIDTH($bits(mem_event_t)),
      .DEPTH(EVENT_DEPTH)
  ) u_events (
      .clk      (clk),
      .reset    (reset),
      .in_valid (error_push || unexpected_push),
      .in_ready (event_in_ready),
      .in_data  (push_event),
      .out_valid(event_valid),
      .out_ready(event_ready),
      .out_data (event_data),
      // Room is checked by in_ready
      .count    ()
  );

endmodule
