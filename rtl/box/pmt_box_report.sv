// =============================================================================
// pmt_box_report.sv : boxcar event counters and error log
// =============================================================================

module pmt_box_report
  import pmt_pkg::*;
#(
    parameter int LOG_DEPTH = 4,
    parameter int COUNTERS  = 4
) (
    input  logic                                         clk,
    input  logic                                         reset,
    input  logic                                         history_lost,
    input  logic                                         statistics_lost,
    input  beam_t                                        lost_beam,
    input  logic               [                   15:0] lost_block,
    input  fine_trial_t                                  lost_trial,
    input  logic                                         invalid_trial,
    input  beam_t                                        invalid_beam,
    input  logic                                         epoch_start,
    input  beam_t                                        epoch_beam,
           pmt_count_if.source                           count,
           pmt_log_if.source                             log,
    output logic               [$clog2(LOG_DEPTH+1)-1:0] log_count
);

  localparam logic [7:0] LOG_HISTORY_ECC = 8'h01;
  localparam logic [7:0] LOG_STATISTICS_ECC = 8'h02;

  typedef enum logic [1:0] {
    COUNT_HISTORY_LOST     = 2'd0,
    COUNT_STATISTICS_RESET = 2'd1,
    COUNT_INVALID_TRIALS   = 2'd2,
    COUNT_EPOCH_STARTS     = 2'd3
  } counter_id_t;

  // ---------------------------------------------------------------------------
  // Counters: one pending increment per counter, lowest id first
  // ---------------------------------------------------------------------------
  logic  count_event  [COUNTERS];
  beam_t count_beam_in[COUNTERS];
  logic  pending      [COUNTERS];
  beam_t pending_beam [COUNTERS];
  logic  drain        [COUNTERS];

  assign count_event[COUNT_HISTORY_LOST] = history_lost;
  assign count_beam_in[COUNT_HISTORY_LOST] = lost_beam;
  assign count_event[COUNT_STATISTICS_RESET] = statistics_lost;
  assign count_beam_in[COUNT_STATISTICS_RESET] = lost_beam;
  assign count_event[COUNT_INVALID_TRIALS] = invalid_trial;
  assign count_beam_in[COUNT_INVALID_TRIALS] = invalid_beam;
  assign count_event[COUNT_EPOCH_STARTS] = epoch_start;
  assign count_beam_in[COUNT_EPOCH_STARTS] = epoch_beam;

  always_comb begin
    logic taken;
    taken = 1'b0;
    for (int i = 0; i < COUNTERS; i++) begin
      drain[i] = pending[i] && !taken;
      taken    = taken || pending[i];
    end
  end

  always_ff @(posedge clk) begin
    if (reset) begin
      for (int i = 0; i < COUNTERS; i++) begin
        pending[i] <= 1'b0;
      end
      count.valid <= 1'b0;
    end else begin
      for (int i = 0; i < COUNTERS; i++) begin
        pending[i] <= count_event[i] || (pending[i] && !drain[i]);
      end
      count.valid <= 1'b0;
      for (int i = COUNTERS - 1; i >= 0; i--) begin
        if (drain[i]) begin
          count.valid <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < COUNTERS; i++) begin
      if (count_event[i]) begin
        pending_beam[i] <= count_beam_in[i];
      end
    end
    for (int i = COUNTERS - 1; i >= 0; i--) begin
      if (drain[i]) begin
        count.counter <= COUNTER_ID_W'(unsigned'(i));
        count.beam    <= pending_beam[i];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Error log
  // ---------------------------------------------------------------------------
  log_event_t log_entry;
  logic       log_room_now;

  assign log_entry = '{
          unit: UNIT_BOX,
          code: history_lost ? LOG_HISTORY_ECC : LOG_STATISTICS_ECC,
          beam: 8'(lost_beam),
          info: {16'(lost_trial), lost_block}
      };

  pmt_sync_fifo #(
      .WIDTH($bits(log_event_t)),
      .DEPTH(LOG_DEPTH)
  ) u_log_queue (
      .clk      (clk),
      .reset    (reset),
      .in_valid (history_lost || statistics_lost),
      .in_ready (log_room_now),
      .in_data  (log_entry),
      .out_valid(log.valid),
      .out_ready(log.ready),
      .out_data (log.event_entry),
      .count    (log_count)
  );

endmodule
