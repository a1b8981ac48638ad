// =============================================================================
// pmt_box_window.sv : running box sums over the last 64 samples
// =============================================================================

module pmt_box_window
  import pmt_pkg::*;
(
    input  logic         clk,
    input  logic         advance,
    input  logic         load,
    input  fine_sample_t sample,
    input  fine_sample_t load_history[ MAX_BOX_WIDTH],
    input  box_sum_t     load_sum    [NUM_BOX_WIDTHS],
    input  box_count_t   load_count  [NUM_BOX_WIDTHS],
    input  box_bad_t     load_bad    [NUM_BOX_WIDTHS],
    output box_sum_t     box_sum     [NUM_BOX_WIDTHS],
    output box_count_t   box_count   [NUM_BOX_WIDTHS],
    output box_bad_t     box_bad     [NUM_BOX_WIDTHS]
);

  // Samples before the current one, newest at index 0
  fine_sample_t past[MAX_BOX_WIDTH];

  // ---------------------------------------------------------------------------
  // Running sums: add the new sample, drop the one leaving each box
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (advance) begin
      for (int i = 0; i < NUM_BOX_WIDTHS; i++) begin
        fine_sample_t leaving;
        leaving = load ? load_history[(1<<i)-1] : past[(1<<i)-1];
        box_sum[i] <= (load ? load_sum[i] : box_sum[i]) + box_sum_t'(sample.sum) -
            box_sum_t'(leaving.sum);
        box_count[i] <= (load ? load_count[i] : box_count[i]) + box_count_t'(sample.count) -
            box_count_t'(leaving.count);
        box_bad[i] <= (load ? load_bad[i] : box_bad[i]) + box_bad_t'(sample.invalid) -
            box_bad_t'(leaving.invalid);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Sample shift register
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (advance) begin
      past[0] <= sample;
      for (int j = 1; j < MAX_BOX_WIDTH; j++) begin
        past[j] <= load ? load_history[j-1] : past[j-1];
      end
    end
  end

endmodule
