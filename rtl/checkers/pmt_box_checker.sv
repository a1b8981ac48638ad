// =============================================================================
// pmt_box_checker.sv : sample order, credits and error reports of pmt_box
// =============================================================================

module pmt_box_checker
  import pmt_pkg::*;
#(
    parameter int OUTPUT_DEPTH  = 24,
    parameter int OUTSTANDING_W = 5
) (
    input logic                              clk,
    input logic                              reset,
    input logic                              pop,
    input beam_t                             head_beam,
    input fine_trial_t                       head_trial,
    input sample_index_t                     head_sample,
    input logic                              head_first,
    input logic                              head_last,
    input logic          [              1:0] input_count,
    input logic                              best_valid,
    input logic                              output_room,
    input logic          [OUTSTANDING_W-1:0] outstanding,
    input logic          [OUTSTANDING_W-1:0] output_count,
    input logic                              history_lost,
    input logic                              statistics_lost,
    input logic                              result_valid,
    input beam_t                             result_beam,
    input fine_trial_t                       result_trial,
    input sample_index_t                     result_sample,
    input logic                              statistics_write,
    input beam_t                             statistics_write_beam,
    input fine_trial_t                       statistics_write_trial
);

  localparam fine_trial_t LAST_TRIAL = fine_trial_t'(NUM_FINE_TRIALS - 1);
  localparam sample_index_t LAST_SAMPLE = sample_index_t'(BLOCK_SPECTRA - 1);

  // ---------------------------------------------------------------------------
  // Fine samples arrive trial by trial, sample by sample
  // ---------------------------------------------------------------------------
  logic          in_block;
  beam_t         last_beam;
  fine_trial_t   last_trial;
  sample_index_t last_sample;

  always_ff @(posedge clk) begin
    if (reset) begin
      in_block <= 1'b0;
    end else if (pop) begin
      in_block    <= !head_last;
      last_beam   <= head_beam;
      last_trial  <= head_trial;
      last_sample <= head_sample;
    end
  end

  first_opens_block :
  assert property (@(posedge clk) disable iff (reset)
                   pop && head_first |-> !in_block && head_trial == '0 && head_sample == '0);

  block_continues :
  assert property (@(posedge clk) disable iff (reset)
                   pop && in_block |-> !head_first && head_beam == last_beam &&
                   ((head_trial == last_trial && head_sample == last_sample + 1'b1) ||
                    (head_trial == last_trial + 1'b1 && head_sample == '0 &&
                     last_sample == LAST_SAMPLE)));

  last_closes_block :
  assert property (@(posedge clk) disable iff (reset)
                   pop && head_last |-> head_trial == LAST_TRIAL && head_sample == LAST_SAMPLE);

  input_count_in_range :
  assert property (@(posedge clk) disable iff (reset) input_count <= 2'd2);

  // ---------------------------------------------------------------------------
  // Credits cover every sample in flight
  // ---------------------------------------------------------------------------
  outstanding_in_range :
  assert property (@(posedge clk) disable iff (reset) int'(outstanding) <= OUTPUT_DEPTH);

  queued_within_credits :
  assert property (@(posedge clk) disable iff (reset) output_count <= outstanding);

  result_finds_room :
  assert property (@(posedge clk) disable iff (reset) best_valid |-> output_room);

  // ---------------------------------------------------------------------------
  // One error report at a time
  // ---------------------------------------------------------------------------
  one_loss_at_a_time :
  assert property (@(posedge clk) disable iff (reset) !(history_lost && statistics_lost));

  // ---------------------------------------------------------------------------
  // A statistics entry is written two cycles after its trial's last result
  // ---------------------------------------------------------------------------
  logic        [1:0] last_result;
  beam_t             last_result_beam [2];
  fine_trial_t       last_result_trial[2];

  always_ff @(posedge clk) begin
    if (reset) begin
      last_result <= '0;
    end else begin
      last_result <= {last_result[0], result_valid && result_sample == LAST_SAMPLE};
    end
    last_result_beam[0]  <= result_beam;
    last_result_trial[0] <= result_trial;
    last_result_beam[1]  <= last_result_beam[0];
    last_result_trial[1] <= last_result_trial[0];
  end

  statistics_follow_results :
  assert property (@(posedge clk) disable iff (reset) statistics_write == last_result[1]);

  statistics_write_names_trial :
  assert property (@(posedge clk) disable iff (reset)
                   statistics_write |-> statistics_write_beam == last_result_beam[1] &&
                   statistics_write_trial == last_result_trial[1]);

endmodule
