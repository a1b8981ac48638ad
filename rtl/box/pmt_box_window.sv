// =============================================================================
// pmt_box_window.sv : running box sums over the last 64 samples
// =============================================================================

module pmt_box_window
  import pmt_pkg::*;
#(
    parameter  int TAIL_SAMPLES = 16,
    localparam int WORD_W       = 4 * $bits(fine_sample_t)
) (
    input  logic               clk,
    input  logic               reset,
    input  logic               advance,
    input  logic               load,
    input  fine_sample_t       sample,
    input  logic         [1:0] sample_position,
    input  fine_sample_t       load_tail      [  TAIL_SAMPLES],
    input  logic               load_lost,
    input  box_sum_t           load_sum       [NUM_BOX_WIDTHS],
    input  box_count_t         load_count     [NUM_BOX_WIDTHS],
    input  box_bad_t           load_bad       [NUM_BOX_WIDTHS],
    output box_sum_t           box_sum        [NUM_BOX_WIDTHS],
    output box_count_t         box_count      [NUM_BOX_WIDTHS],
    output box_bad_t           box_bad        [NUM_BOX_WIDTHS],

    // Trial copy streams
    input  logic              prefetch_ready,
    input  logic              ready_copy,
    input  logic              flush,
    output logic              stream_ready,
    output logic              stream_copy,
    output logic              copy_read,
    output logic [       4:0] copy_read_address,
    input  logic [WORD_W-1:0] copy_read_data,
    input  logic              copy_read_lost
);

  localparam int SAMPLE_W = $bits(fine_sample_t);
  localparam int TAIL_WIDTHS = $clog2(TAIL_SAMPLES) + 1;
  localparam int PAIRS = 8;
  localparam int OLDER = NUM_BOX_WIDTHS - 1;
  localparam int NEWER = NUM_BOX_WIDTHS - 2;

  localparam fine_sample_t LOST_SAMPLE = '{invalid: 1'b1, count: '0, sum: '0};

  // ---------------------------------------------------------------------------
  // Stream reads, a word of the older half then one of the newer half
  // ---------------------------------------------------------------------------
  // The widths of 64 and 32 samples drop history samples s and 32 + s at
  // sample s, so each takes one copy word every four samples. Once the words
  // of the trial in progress are all read, the first pair of the prefetched
  // trial follows, so that the next trial can start without a gap.
  logic [       3:0] pair;
  logic              pair_copy;
  logic              second_read;
  logic              fresh;
  logic              fresh_newer;
  logic [WORD_W-1:0] next_word   [2];
  logic              next_lost   [2];
  logic              next_valid  [2];
  logic [WORD_W-1:0] current_word[2];
  logic              poisoned    [2];
  logic              window_lost;
  logic              start_pair;
  logic              word_start;
  logic              read_copy;

  assign word_start = advance && sample_position == 2'd0;
  assign start_pair = !second_read && !next_valid[0] && !next_valid[1] && !fresh &&
                      (int'(pair) < PAIRS || prefetch_ready);
  assign read_copy = (int'(pair) < PAIRS) ? pair_copy : ready_copy;

  assign copy_read = start_pair || second_read;
  assign copy_read_address = {read_copy, second_read, pair[2:0]};
  assign stream_ready = next_valid[0] && next_valid[1];
  assign stream_copy = pair_copy;

  always_ff @(posedge clk) begin
    if (reset) begin
      pair        <= 4'(PAIRS);
      pair_copy   <= 1'b0;
      second_read <= 1'b0;
      fresh       <= 1'b0;
      for (int k = 0; k < 2; k++) begin
        next_valid[k] <= 1'b0;
      end
    end else if (flush) begin
      // A read in flight is dropped with the pair it belongs to
      pair        <= 4'(PAIRS);
      second_read <= 1'b0;
      fresh       <= 1'b0;
      for (int k = 0; k < 2; k++) begin
        next_valid[k] <= 1'b0;
      end
    end else begin
      fresh <= copy_read;
      if (start_pair) begin
        second_read <= 1'b1;
        if (int'(pair) == PAIRS) begin
          pair      <= '0;
          pair_copy <= ready_copy;
        end
      end else if (second_read) begin
        second_read <= 1'b0;
        pair        <= pair + 1'b1;
      end
      for (int k = 0; k < 2; k++) begin
        if (fresh && int'(fresh_newer) == k) begin
          next_valid[k] <= 1'b1;
        end else if (word_start) begin
          next_valid[k] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    fresh_newer <= second_read;
    if (fresh) begin
      next_word[fresh_newer] <= copy_read_data;
      next_lost[fresh_newer] <= copy_read_lost;
    end
  end

  // A double-bit error in a copy word spoils its box until the trial ends
  logic poisoned_next[2];

  always_comb begin
    for (int k = 0; k < 2; k++) begin
      poisoned_next[k] = word_start ? (poisoned[k] && !load) || next_lost[k] : poisoned[k];
    end
  end

  always_ff @(posedge clk) begin
    for (int k = 0; k < 2; k++) begin
      poisoned[k] <= !reset && poisoned_next[k];
    end
  end

  always_ff @(posedge clk) begin
    if (word_start) begin
      window_lost <= load ? load_lost : window_lost;
      for (int k = 0; k < 2; k++) begin
        current_word[k] <= next_word[k];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Samples leaving each box
  // ---------------------------------------------------------------------------
  fine_sample_t past       [  TAIL_SAMPLES];
  fine_sample_t leaving    [NUM_BOX_WIDTHS];
  logic         trial_lost;

  assign trial_lost = load ? load_lost : window_lost;

  always_comb begin
    for (int i = 0; i < TAIL_WIDTHS; i++) begin
      leaving[i] = load ? load_tail[(1<<i)-1] : past[(1<<i)-1];
    end
    for (int k = 0; k < 2; k++) begin
      logic [WORD_W-1:0] word;
      word = (sample_position == 2'd0) ? next_word[k] : current_word[k];
      leaving[OLDER-k] = trial_lost ? LOST_SAMPLE :
          fine_sample_t'(word[sample_position*SAMPLE_W+:SAMPLE_W]);
    end
  end

  // ---------------------------------------------------------------------------
  // Running sums: add the new sample, drop the one leaving each box
  // ---------------------------------------------------------------------------
  box_bad_t bad_total[NUM_BOX_WIDTHS];
  box_bad_t bad_next [NUM_BOX_WIDTHS];

  always_comb begin
    for (int i = 0; i < NUM_BOX_WIDTHS; i++) begin
      bad_next[i] = advance ? (load ? load_bad[i] : bad_total[i]) + box_bad_t'(sample.invalid) -
          box_bad_t'(leaving[i].invalid) : bad_total[i];
    end
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      for (int i = 0; i < NUM_BOX_WIDTHS; i++) begin
        box_sum[i] <= (load ? load_sum[i] : box_sum[i]) + box_sum_t'(sample.sum) -
            box_sum_t'(leaving[i].sum);
        box_count[i] <= (load ? load_count[i] : box_count[i]) + box_count_t'(sample.count) -
            box_count_t'(leaving[i].count);
      end
    end
  end

  // The bad counts leave from flops with the poisoned boxes already forced,
  // because the S/N lanes may be laid out in another partition
  always_ff @(posedge clk) begin
    for (int i = 0; i < NUM_BOX_WIDTHS; i++) begin
      bad_total[i] <= bad_next[i];
      box_bad[i]   <= bad_next[i];
    end
    if (!reset && poisoned_next[0]) begin
      box_bad[OLDER] <= '1;
    end
    if (!reset && poisoned_next[1]) begin
      box_bad[NEWER] <= '1;
    end
  end

  // ---------------------------------------------------------------------------
  // Newest samples, for the boxes of up to 16 samples
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (advance) begin
      past[0] <= sample;
      for (int j = 1; j < TAIL_SAMPLES; j++) begin
        past[j] <= load ? load_tail[j-1] : past[j-1];
      end
    end
  end

endmodule
