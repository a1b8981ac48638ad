// =============================================================================
// pmt_cnd_checker.sv : record order and event rules of pmt_cnd
// =============================================================================

module pmt_cnd_checker
  import pmt_pkg::*;
#(
    parameter  int OUTPUT_DEPTH   = 4,
    localparam int OUTPUT_COUNT_W = $clog2(OUTPUT_DEPTH + 1)
) (
    input logic                       clk,
    input logic                       reset,
    input logic                       pop,
    input logic                       head_first,
    input logic                       head_last,
    input logic  [               1:0] input_count,
    input logic                       processing,
    input logic                       event_valid,
    input logic                       event_opened,
    input logic                       event_continuation,
    input logic                       event_dropped,
    input logic                       slot_lost,
    input logic                       emit,
    input beam_t                      record_beam_field,
    input seq_t                       record_peak_seq,
    input logic  [              15:0] record_peak_trial,
    input logic                       record_room,
    input logic                       offer_room,
    input logic  [OUTPUT_COUNT_W-1:0] record_count,
    input logic  [OUTPUT_COUNT_W-1:0] offer_count,
    input logic                       flush_done,
    input beam_t                      table_beam,
    input logic                       log_push,
    input logic                       log_room_now,
    input logic                       block_done
);

  // ---------------------------------------------------------------------------
  // Records of a beam leave in peak-time order, ties by lower trial
  // ---------------------------------------------------------------------------
  logic         have_last    [NUM_BEAMS];
  seq_t         last_peak    [NUM_BEAMS];
  logic  [15:0] last_trial   [NUM_BEAMS];
  beam_t        record_beam;
  logic         record_later;

  assign record_beam = record_beam_field;
  assign record_later = $signed(
      record_peak_seq - last_peak[record_beam]
  ) > 0 ||
      (record_peak_seq == last_peak[record_beam] && record_peak_trial > last_trial[record_beam]);

  always_ff @(posedge clk) begin
    if (reset) begin
      for (int b = 0; b < NUM_BEAMS; b++) begin
        have_last[b] <= 1'b0;
      end
    end else begin
      if (emit) begin
        have_last[record_beam]  <= 1'b1;
        last_peak[record_beam]  <= record_peak_seq;
        last_trial[record_beam] <= record_peak_trial;
      end
      // An epoch start restarts the order of its beam
      if (flush_done) begin
        have_last[table_beam] <= 1'b0;
      end
    end
  end

  records_in_peak_order :
  assert property (@(posedge clk) disable iff (reset)
                   emit && have_last[record_beam] |-> record_later);

  // ---------------------------------------------------------------------------
  // Queues and counters
  // ---------------------------------------------------------------------------
  emit_finds_room :
  assert property (@(posedge clk) disable iff (reset) emit |-> record_room && offer_room);

  output_counts_in_range :
  assert property (@(posedge clk) disable iff (reset) int'(offer_count) <= OUTPUT_DEPTH &&
                   int'(record_count) <= OUTPUT_DEPTH);

  log_finds_room :
  assert property (@(posedge clk) disable iff (reset) log_push |-> log_room_now);

  one_count_per_cycle :
  assert property (@(posedge clk) disable iff (reset) $onehot0(
      {event_opened, event_dropped, emit, slot_lost}
  ));

  continuation_opens :
  assert property (@(posedge clk) disable iff (reset) event_continuation |-> event_opened);

  // ---------------------------------------------------------------------------
  // Events are clustered only between block starts and block ends
  // ---------------------------------------------------------------------------
  events_while_processing :
  assert property (@(posedge clk) disable iff (reset) event_valid |-> processing);

  pop_while_processing :
  assert property (@(posedge clk) disable iff (reset) pop |-> processing);

  first_and_last_distinct :
  assert property (@(posedge clk) disable iff (reset) pop |-> !(head_first && head_last));

  input_count_in_range :
  assert property (@(posedge clk) disable iff (reset) input_count <= 2'd2);

  // ---------------------------------------------------------------------------
  // Beam-block ends are spaced by a whole block of results and its close
  // ---------------------------------------------------------------------------
  localparam int BLOCK_END_CYCLES = 23;
  localparam int BLOCK_DONE_SPACING = NUM_FINE_TRIALS * BLOCK_SPECTRA + BLOCK_END_CYCLES;

  logic        done_before;
  logic [31:0] done_distance;

  always_ff @(posedge clk) begin
    if (reset) begin
      done_before   <= 1'b0;
      done_distance <= '0;
    end else if (block_done) begin
      done_before   <= 1'b1;
      done_distance <= 32'd1;
    end else if (done_distance < 32'(BLOCK_DONE_SPACING)) begin
      done_distance <= done_distance + 32'd1;
    end
  end

  block_done_spacing :
  assert property (@(posedge clk) disable iff (reset)
                   block_done && done_before |-> done_distance >= 32'(BLOCK_DONE_SPACING));

endmodule
