// =============================================================================
// pmt_mem_id_timer.sv : outstanding bursts, timeout and quarantine per ID
// =============================================================================

// Occupancy outputs of the FIFOs that need none are left open
/* verilator lint_off PINCONNECTEMPTY */

module pmt_mem_id_timer
  import pmt_mem_pkg::*;
#(
    parameter logic [1:0] ID = 2'd0
) (
    input  logic                         clk,
    input  logic                         reset,
    input  logic       [           15:0] timeout_cycles,
    input  logic                         fatal,
    input  logic                         issue,
    input  logic                         complete,
    input  logic                         present,
    output logic       [OUTSTANDING_W:0] outstanding,
    output logic                         quarantined,
    output logic                         timeout_pulse,
    output logic                         fatal_pulse,
    output logic                         event_room,
    output logic                         event_valid,
    input  logic                         event_ready,
    output mem_event_t                   event_data
);

  localparam int unsigned EVENT_DEPTH = 4;

  logic       [           15:0] timer;
  logic       [OUTSTANDING_W:0] owed;
  logic       [           15:0] late_total;
  logic                         quiet;
  logic                         expire;
  logic                         late_complete;
  logic                         push;
  mem_event_t                   push_event;
  logic       [            2:0] fifo_count;

  // ---------------------------------------------------------------------------
  // Timer
  // ---------------------------------------------------------------------------
  assign quarantined   = owed != '0;
  assign quiet         = outstanding != '0 && !present && !fatal;
  assign expire        = quiet && timeout_cycles != '0 && (timer + 16'd1 == timeout_cycles);
  assign timeout_pulse = expire && !quarantined;
  assign fatal_pulse   = expire && quarantined;
  assign late_complete = complete && quarantined;

  always_ff @(posedge clk) begin
    if (reset) begin
      timer       <= '0;
      outstanding <= '0;
      owed        <= '0;
      late_total  <= '0;
    end else begin
      timer       <= (quiet && !expire) ? timer + 16'd1 : '0;
      outstanding <= outstanding + (OUTSTANDING_W + 1)'(issue) - (OUTSTANDING_W + 1)'(complete);

      if (timeout_pulse) begin
        owed       <= outstanding;
        late_total <= '0;
      end else if (late_complete) begin
        owed       <= owed - 1'b1;
        late_total <= late_total + 16'd1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Events
  // ---------------------------------------------------------------------------
  // A late burst counts LATE, and the last one also logs the return to service
  always_comb begin
    push       = 1'b0;
    push_event = make_event(1'b0, 1'b0, 8'd0, '0, 32'd0);
    if (timeout_pulse) begin
      push       = 1'b1;
      push_event = make_event(1'b1, 1'b1, MEM_TIMEOUT_ID0 + 8'(ID), '0, {16'd0, 16'(outstanding)});
    end else if (fatal_pulse) begin
      push       = 1'b1;
      push_event = make_event(1'b1, 1'b1, MEM_FATAL, '0, {30'd0, ID});
    end else if (late_complete) begin
      push = 1'b1;
      push_event = make_event(
        1'b1,
        owed == (OUTSTANDING_W + 1)'(1'b1),
        MEM_LATE_ID0 + 8'(ID),
        '0,
        {
          16'd0, late_total + 16'd1
        }
      );
    end
  end

  // Two entries stay free for a timeout or fatal event
  assign event_room = fifo_count <= 3'(EVENT_DEPTH - 2);

  pmt_sync_fifo #(
      .WIDTH($bits(mem_event_t)),
      .DEPTH(EVENT_DEPTH)
  ) u_events (
      .clk      (clk),
      .reset    (reset),
      .in_valid (push),
      // Late responses wait for event_room, which keeps two entries free
      .in_ready (),
      .in_data  (push_event),
      .out_valid(event_valid),
      .out_ready(event_ready),
      .out_data (event_data),
      .count    (fifo_count)
  );

endmodule
