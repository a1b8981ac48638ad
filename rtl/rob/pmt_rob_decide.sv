// =============================================================================
// pmt_rob_decide.sv : packet case at the end of frame
// =============================================================================

module pmt_rob_decide
  import pmt_pkg::*;
  import pmt_rob_pkg::*;
(
    // Packet and its beam
    input  logic                       finish,
    input  logic                       good_packet,
    input  seq_t                       packet_seq,
    input  logic                       is_outside,
    input  seq_t                       base_after,
    input  seq_t                       head,
    input  logic                       lost,
    input  logic                       rejoin_blocked,
    input  logic                       rejoining,
    input  seq_t                       rejoin_at,
    input  logic                       duplicate,
    input  logic                       target_shared,
    input  logic                       target_pending,
    input  logic                       ahead_logged,
    input  logic                       resync_fire,
    input  seq_t                       resync_target,
    // Outcome
    output decide_t                    decided,
    output logic                       decided_ahead,
    output logic                       decided_late,
    output logic                       decided_accept,
    output logic                       decided_slide,
    output logic                       decided_rejoin_start,
    output logic                       decided_rejoin_drop,
    output seq_t                       rejoin_target,
    output logic    [COUNTER_ID_W-1:0] decide_counter,
    output logic                       decide_log_valid,
    output logic    [             7:0] decide_log_code,
    output logic    [            31:0] decide_log_info
);

  localparam int WINDOW = ROB_WINDOW;

  // Counter ids and log codes
  localparam logic [COUNTER_ID_W-1:0] COUNT_WRITTEN = 8'd0;
  localparam logic [COUNTER_ID_W-1:0] COUNT_DUPLICATE = 8'd1;
  localparam logic [COUNTER_ID_W-1:0] COUNT_LATE = 8'd2;
  localparam logic [COUNTER_ID_W-1:0] COUNT_AHEAD = 8'd3;
  localparam logic [COUNTER_ID_W-1:0] COUNT_OUTSIDE = 8'd4;
  localparam logic [COUNTER_ID_W-1:0] COUNT_OVERRUN = 8'd5;
  localparam logic [COUNTER_ID_W-1:0] COUNT_REJOIN_DROP = 8'd6;
  localparam logic [COUNTER_ID_W-1:0] COUNT_ABORTED = 8'd7;
  localparam logic [7:0] LOG_BEAM_AHEAD = 8'd2;
  localparam logic [7:0] LOG_STREAM_RESYNC = 8'd3;
  localparam logic [7:0] LOG_BEAM_REJOIN = 8'd5;

  assign rejoin_target = block_ceiling(packet_seq);

  // ---------------------------------------------------------------------------
  // Packet case, first match wins
  // ---------------------------------------------------------------------------
  always_comb begin
    decided_ahead        = 1'b0;
    decided_late         = 1'b0;
    decided_rejoin_start = 1'b0;
    decided_rejoin_drop  = 1'b0;
    decided_slide        = 1'b0;
    decided_accept       = 1'b0;
    decided              = DECIDE_DROP;
    decide_counter       = COUNT_ABORTED;
    if (!good_packet) begin
      decide_counter = COUNT_ABORTED;
    end else if (is_outside) begin
      decide_counter = COUNT_OUTSIDE;
    end else if (sdiff(packet_seq, base_after) > WINDOW) begin
      decided_ahead  = 1'b1;
      decide_counter = COUNT_AHEAD;
    end else if (sdiff(packet_seq, head) < 0) begin
      decided_late   = 1'b1;
      decide_counter = COUNT_LATE;
    end else begin
      decided_accept = 1'b1;
      decided_slide = sdiff(packet_seq, head) >= WINDOW;
      decided_rejoin_start = lost && !rejoin_blocked;
      if (lost && (rejoin_blocked || packet_seq != rejoin_target)) begin
        decided_rejoin_drop = 1'b1;
      end else if (rejoining && sdiff(packet_seq, rejoin_at) < 0) begin
        decided_rejoin_drop = 1'b1;
      end
      if (decided_rejoin_drop) begin
        decide_counter = COUNT_REJOIN_DROP;
      end else if (duplicate) begin
        decide_counter = COUNT_DUPLICATE;
      end else if (target_shared) begin
        decided        = DECIDE_SHARED;
        decide_counter = COUNT_WRITTEN;
      end else if (target_pending) begin
        decided        = DECIDE_PLACE;
        decide_counter = COUNT_WRITTEN;
      end else begin
        decided        = DECIDE_OVERRUN;
        decide_counter = COUNT_OVERRUN;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Commit log: resynchronization, rejoin, or a beam running ahead
  // ---------------------------------------------------------------------------
  always_comb begin
    decide_log_valid = 1'b0;
    decide_log_code  = LOG_BEAM_AHEAD;
    decide_log_info  = packet_seq;
    if (resync_fire) begin
      decide_log_valid = 1'b1;
      decide_log_code  = LOG_STREAM_RESYNC;
      decide_log_info  = resync_target;
    end else if (finish && good_packet && decided_rejoin_start) begin
      decide_log_valid = 1'b1;
      decide_log_code  = LOG_BEAM_REJOIN;
      decide_log_info  = rejoin_target;
    end else if (finish && decided_ahead && !ahead_logged) begin
      decide_log_valid = 1'b1;
    end
  end

endmodule
