// =============================================================================
// pmt_coi_trigger.sv : trigger message queue and stream
// =============================================================================

module pmt_coi_trigger
  import pmt_pkg::*;
#(
    parameter  int QUEUE_MESSAGES = 4,
    parameter  int MESSAGE_BEATS  = 4,
    localparam int MESSAGE_W      = MESSAGE_BEATS * TRIGGER_DATA_W,
    localparam int BEAT_W         = $clog2(MESSAGE_BEATS)
) (
    input  logic                       clk,
    input  logic                       reset,
    // Messages from the decision
    input  logic                       push,
    input  logic  [     MESSAGE_W-1:0] message,
    input  beam_t                      message_beam,
    output logic                       room,
    // Trigger stream
    output logic                       m_axis_trigger_tvalid,
    input  logic                       m_axis_trigger_tready,
    output logic  [TRIGGER_DATA_W-1:0] m_axis_trigger_tdata,
    output logic                       m_axis_trigger_tlast,
    // Last beat taken
    output logic                       sent,
    output beam_t                      sent_beam
);

  typedef struct packed {
    beam_t                beam;
    logic [MESSAGE_W-1:0] beats;
  } entry_t;

  // ---------------------------------------------------------------------------
  // Message queue
  // ---------------------------------------------------------------------------
  entry_t              head;
  logic                head_valid;
  logic                head_pop;
  logic                beat_taken;
  logic   [BEAT_W-1:0] beat;


  pmt_sync_fifo #(
      .WIDTH($bits(entry_t)),
      .DEPTH(QUEUE_MESSAGES)
  ) u_queue (
      .clk      (clk),
      .reset    (reset),
      .in_valid (push),
      .in_ready (room),
      .in_data  ({message_beam, message}),
      .out_valid(head_valid),
      .out_ready(head_pop),
      .out_data (head),
      // Room for a message comes from in_ready
      /* verilator lint_off PINCONNECTEMPTY */
      .count    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // ---------------------------------------------------------------------------
  // Beats
  // ---------------------------------------------------------------------------
  // TVALID falls in the first cycle of reset, which ARESETn allows because
  // the receiver is reset with the core.
  assign m_axis_trigger_tvalid = head_valid && !reset;
  assign m_axis_trigger_tdata  = head.beats[beat*TRIGGER_DATA_W+:TRIGGER_DATA_W];
  assign m_axis_trigger_tlast  = beat == BEAT_W'(MESSAGE_BEATS - 1);
  assign beat_taken            = m_axis_trigger_tvalid && m_axis_trigger_tready;
  assign head_pop              = beat_taken && m_axis_trigger_tlast;

  always_ff @(posedge clk) begin
    if (reset) begin
      beat <= '0;
    end else if (beat_taken) begin
      beat <= m_axis_trigger_tlast ? '0 : beat + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (reset) begin
      sent <= 1'b0;
    end else begin
      sent <= head_pop;
    end
  end

  always_ff @(posedge clk) begin
    sent_beam <= head.beam;
  end

endmodule
