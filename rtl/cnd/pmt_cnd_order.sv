// =============================================================================
// pmt_cnd_order.sv : peak-time rank of the closing clusters
// =============================================================================

module pmt_cnd_order
  import pmt_pkg::*;
#(
    localparam int INDEX_W = $clog2(OPEN_CLUSTERS)
) (
    input  logic                            clk,
    input  logic                            reset,
    input  logic                            start,
    input  logic        [OPEN_CLUSTERS-1:0] closing,
    input  cluster_t                        slots       [OPEN_CLUSTERS],
    // Slot compared in this cycle, read through the table's read port
    output logic        [OPEN_CLUSTERS-1:0] pivot_select,
    input  seq_t                            pivot_seq,
    input  fine_trial_t                     pivot_trial,
    output logic                            done,
    output logic        [      INDEX_W-1:0] rank        [OPEN_CLUSTERS]
);

  // Earlier peak time first, then the lower peak trial
  function automatic logic peak_before(input seq_t a_seq, input fine_trial_t a_trial,
                                       input seq_t b_seq, input fine_trial_t b_trial);
    logic signed [SEQ_W-1:0] difference;
    difference = $signed(a_seq - b_seq);
    return difference < 0 || (difference == 0 && a_trial < b_trial);
  endfunction

  // ---------------------------------------------------------------------------
  // One slot per cycle: which closing slots come before it
  // ---------------------------------------------------------------------------
  logic                     running;
  logic [      INDEX_W-1:0] index;
  logic                     count_valid;
  logic                     count_last;
  logic [      INDEX_W-1:0] count_index;
  logic [OPEN_CLUSTERS-1:0] earlier;

  always_ff @(posedge clk) begin
    if (reset) begin
      running     <= 1'b0;
      index       <= '0;
      count_valid <= 1'b0;
      count_last  <= 1'b0;
      done        <= 1'b0;
    end else begin
      if (start) begin
        running <= 1'b1;
        index   <= '0;
      end else if (running) begin
        index <= index + 1'b1;
        if (int'(index) == OPEN_CLUSTERS - 1) begin
          running <= 1'b0;
        end
      end
      count_valid <= running;
      count_last  <= running && int'(index) == OPEN_CLUSTERS - 1;
      done        <= count_valid && count_last;
    end
  end

  assign pivot_select = running ? OPEN_CLUSTERS'(1) << index : '0;

  always_ff @(posedge clk) begin
    count_index <= index;
    for (int i = 0; i < OPEN_CLUSTERS; i++) begin
      earlier[i] <= closing[i] &&
          peak_before(slots[i].peak_seq, slots[i].peak_trial, pivot_seq, pivot_trial);
    end
  end

  // ---------------------------------------------------------------------------
  // Rank is the number of earlier closing slots
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (count_valid) begin
      rank[count_index] <= INDEX_W'(unsigned'($countones(earlier)));
    end
  end

endmodule
