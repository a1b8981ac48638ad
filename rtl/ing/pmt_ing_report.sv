// =============================================================================
// pmt_ing_report.sv : ingest counters, source moves and error log
// =============================================================================

module pmt_ing_report
  import pmt_pkg::*;
(
    input logic              clk,
    input logic              reset,
    input logic              outcome_valid,
    input ing_event_t        outcome,
    input logic              outcome_cut,
    input logic       [15:0] outcome_length,
    input beam_t             outcome_beam,
    input logic       [ 3:0] outcome_entry,
    input logic       [11:0] outcome_vid,
    input logic       [15:0] outcome_source,

    pmt_count_if.source count,
    pmt_log_if.source   log
);

  localparam int LOG_DEPTH = 4;
  localparam int LOST_W = 8;

  // ---------------------------------------------------------------------------
  // Learned binding per beam
  // ---------------------------------------------------------------------------
  logic        learned_valid[NUM_BEAMS];
  logic  [3:0] learned_entry[NUM_BEAMS];
  beam_t       beam_index;
  logic        accepted;
  logic        move;

  assign beam_index = outcome_beam;
  assign accepted = outcome_valid && outcome == ING_ACCEPTED;
  assign move = accepted && learned_valid[beam_index] && learned_entry[beam_index] != outcome_entry;

  always_ff @(posedge clk) begin
    if (reset) begin
      for (int b = 0; b < NUM_BEAMS; b++) begin
        learned_valid[b] <= 1'b0;
        learned_entry[b] <= '0;
      end
    end else if (accepted) begin
      learned_valid[beam_index] <= 1'b1;
      learned_entry[beam_index] <= outcome_entry;
    end
  end

  // ---------------------------------------------------------------------------
  // Error log
  // ---------------------------------------------------------------------------
  logic       log_push;
  logic       log_room;
  logic       log_lost;
  log_event_t log_entry;

  assign log_push = move || (outcome_valid && outcome != ING_ACCEPTED &&
                             outcome != ING_DESTINATION_MAC);
  assign log_lost = log_push && !log_room;

  always_comb begin
    log_entry.unit = UNIT_ING;
    log_entry.code = 8'(outcome);
    log_entry.beam = '0;
    log_entry.info = {16'h0000, outcome_length};
    if (move) begin
      log_entry.code = 8'(ING_SOURCE_MOVE);
      log_entry.beam = 8'(beam_index);
      log_entry.info = {4'h0, learned_entry[beam_index], 4'h0, outcome_entry, outcome_source};
    end else if (outcome == ING_ADMISSION) begin
      log_entry.beam = 8'(beam_index);
      log_entry.info = {4'h0, outcome_vid, outcome_source};
    end else if (outcome == ING_TRUNCATED) begin
      log_entry.info = {31'h0, outcome_cut};
    end
  end

  pmt_sync_fifo #(
      .WIDTH($bits(log_event_t)),
      .DEPTH(LOG_DEPTH)
  ) u_log_fifo (
      .clk      (clk),
      .reset    (reset),
      .in_valid (log_push),
      .in_ready (log_room),
      .in_data  (log_entry),
      .out_valid(log.valid),
      .out_ready(log.ready),
      .out_data (log.event_entry),
      // Room is read from in_ready
      /* verilator lint_off PINCONNECTEMPTY */
      .count    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // ---------------------------------------------------------------------------
  // Counter increments
  // ---------------------------------------------------------------------------
  // A frame outcome takes the port at once. A source move and lost log events
  // wait for a free cycle, which comes before the next accepted frame ends.
  logic               move_pending;
  beam_t              move_beam;
  logic  [LOST_W-1:0] lost_pending;
  logic               lost_issue;
  logic               per_beam;

  assign per_beam   = outcome == ING_ACCEPTED || outcome == ING_ADMISSION;
  assign lost_issue = !outcome_valid && !move_pending && lost_pending != '0;

  always_ff @(posedge clk) begin
    if (reset) begin
      count.valid  <= 1'b0;
      count.counter <= '0;
      count.beam   <= '0;
      move_pending <= 1'b0;
      move_beam    <= '0;
      lost_pending <= '0;
    end else begin
      count.valid <= outcome_valid || move_pending || lost_pending != '0;
      if (outcome_valid) begin
        count.counter <= COUNTER_ID_W'(outcome);
        count.beam    <= per_beam ? beam_index : '0;
      end else if (move_pending) begin
        count.counter <= COUNTER_ID_W'(ING_SOURCE_MOVE);
        count.beam    <= move_beam;
      end else begin
        count.counter <= COUNTER_ID_W'(ING_LOG_LOST);
        count.beam    <= '0;
      end

      move_pending <= move || (move_pending && outcome_valid);
      if (move) begin
        move_beam <= beam_index;
      end

      if (log_lost && !lost_issue && !(&lost_pending)) begin
        lost_pending <= lost_pending + 1'b1;
      end else if (!log_lost && lost_issue) begin
        lost_pending <= lost_pending - 1'b1;
      end
    end
  end

endmodule
