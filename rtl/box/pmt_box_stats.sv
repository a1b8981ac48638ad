// =============================================================================
// pmt_box_stats.sv : per-trial baseline and variance update
// =============================================================================

module pmt_box_stats
  import pmt_pkg::*;
(
    input  logic          clk,
    input  logic          reset,
    input  cfg_search_t   cfg_search    [2],
    input  logic          in_valid,
    input  fine_sample_t  sample,
    input  sample_index_t sample_index,
    input  beam_t         beam,
    input  fine_trial_t   trial,
    input  logic          bank,
    input  box_mean_t     mean,
    input  box_variance_t variance,
    input  box_hold_t     hold,
    input  logic          event_valid,
    input  logic          trial_event,
    output logic          write,
    output beam_t         write_beam,
    output fine_trial_t   write_trial,
    output box_mean_t     write_mean,
    output box_variance_t write_variance,
    output box_hold_t     write_hold,
    output logic          invalid_trial,
    output beam_t         invalid_beam
);

  localparam int BLOCK_SHIFT = $clog2(BLOCK_SPECTRA) + $clog2(NUM_CHANNELS);
  localparam sample_index_t LAST_SAMPLE = sample_index_t'(BLOCK_SPECTRA - 1);

  // ---------------------------------------------------------------------------
  // Stage 1: residual r = sum 2^11 - mu count
  // ---------------------------------------------------------------------------
  logic                 r_valid;
  logic                 r_first;
  logic                 r_last;
  logic signed   [27:0] r_residual;
  logic          [10:0] r_count;
  logic                 r_bad;
  beam_t                r_beam;
  fine_trial_t          r_trial;
  logic                 r_bank;
  box_mean_t            r_mean;
  box_variance_t        r_variance;
  box_hold_t            r_hold;

  always_ff @(posedge clk) begin
    if (reset) begin
      r_valid <= 1'b0;
    end else begin
      r_valid <= in_valid;
    end
  end

  always_ff @(posedge clk) begin
    r_first <= sample_index == '0;
    r_last <= sample_index == LAST_SAMPLE;
    r_residual <= (28'($signed(
        sample.sum
    )) <<< MEAN_FRAC_BITS) - 28'(mean) * 28'($signed(
        {1'b0, sample.count}
    ));
    r_count <= sample.count;
    r_bad <= sample.invalid;
    r_beam <= beam;
    r_trial <= trial;
    r_bank <= bank;
    r_mean <= mean;
    r_variance <= variance;
    r_hold <= hold;
  end

  // ---------------------------------------------------------------------------
  // Stage 2: A and C totals, rounded residual e
  // ---------------------------------------------------------------------------
  logic signed [32:0] mean_total;
  logic        [15:0] count_total;
  logic               bad_total;
  logic signed [32:0] mean_total_next;
  logic        [15:0] count_total_next;
  logic               bad_total_next;
  logic signed [17:0] rounded_residual;
  logic               e_valid;
  logic               e_first;
  logic               e_last;
  logic signed [15:0] e_residual;

  assign mean_total_next  = (r_first ? 33'sd0 : mean_total) + 33'(r_residual);
  assign count_total_next = (r_first ? '0 : count_total) + 16'(r_count);
  assign bad_total_next   = (r_first ? 1'b0 : bad_total) || r_bad;
  assign rounded_residual = 18'((r_residual + 28'sd1024) >>> MEAN_FRAC_BITS);

  always_ff @(posedge clk) begin
    if (reset) begin
      e_valid <= 1'b0;
    end else begin
      e_valid <= r_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (r_valid) begin
      mean_total  <= mean_total_next;
      count_total <= count_total_next;
      bad_total   <= bad_total_next;
    end
    e_first <= r_first;
    e_last  <= r_last;
    if (rounded_residual > 18'sd32767) begin
      e_residual <= 16'sd32767;
    end else if (rounded_residual < -18'sd32767) begin
      e_residual <= -16'sd32767;
    end else begin
      e_residual <= 16'(rounded_residual);
    end
  end

  // Trial totals, held until the update has used them
  logic signed   [32:0] held_mean_total;
  logic          [15:0] held_count_total;
  beam_t                held_beam;
  fine_trial_t          held_trial;
  logic                 held_bank;
  box_mean_t            held_mean;
  box_variance_t        held_variance;
  box_hold_t            held_hold;
  logic          [ 4:0] held_shift;

  always_ff @(posedge clk) begin
    if (r_valid && r_last) begin
      held_mean_total  <= mean_total_next;
      held_count_total <= count_total_next;
      held_beam        <= r_beam;
      held_trial       <= r_trial;
      held_bank        <= r_bank;
      held_mean        <= r_mean;
      held_variance    <= r_variance;
      held_hold        <= r_hold;
      held_shift       <= 5'(unsigned'(BLOCK_SHIFT)) + 5'(cfg_search[r_bank].detect.baseline_shift);
    end
  end

  always_ff @(posedge clk) begin
    if (reset) begin
      invalid_trial <= 1'b0;
    end else begin
      invalid_trial <= r_valid && r_last && bad_total_next;
    end
  end

  always_ff @(posedge clk) begin
    invalid_beam <= r_beam;
  end

  // ---------------------------------------------------------------------------
  // Stages 3 and 4: e squared and its total Q
  // ---------------------------------------------------------------------------
  logic        q_valid;
  logic        q_first;
  logic        q_last;
  logic [29:0] q_square;
  logic [35:0] square_total;
  logic [35:0] square_total_next;
  logic        update_start;

  always_ff @(posedge clk) begin
    if (reset) begin
      q_valid <= 1'b0;
    end else begin
      q_valid <= e_valid;
    end
  end

  always_ff @(posedge clk) begin
    q_first  <= e_first;
    q_last   <= e_last;
    q_square <= 30'($unsigned(32'(e_residual) * 32'(e_residual)));
  end

  assign square_total_next = (q_first ? '0 : square_total) + 36'(q_square);

  always_ff @(posedge clk) begin
    if (q_valid) begin
      square_total <= square_total_next;
    end
  end

  always_ff @(posedge clk) begin
    if (reset) begin
      update_start <= 1'b0;
    end else begin
      update_start <= q_valid && q_last;
    end
  end

  // ---------------------------------------------------------------------------
  // Update: mu' and v', shift L = 5 + LC + k
  // ---------------------------------------------------------------------------
  logic        [ 4:0] shift;
  logic signed [32:0] mean_bias;
  logic signed [45:0] variance_bias;

  // The shift is taken with the trial totals, so the configuration port does not reach the
  // bias and shifter of the update in the same cycle
  assign shift = held_shift;
  assign mean_bias = 33'sd1 <<< (shift - 5'd1);
  assign variance_bias = 46'sd1 <<< (shift - 5'd1);

  logic               u1_valid;
  logic signed [20:0] u1_mean_step;
  logic signed [45:0] u1_square_scaled;
  logic signed [45:0] u1_variance_count;

  always_ff @(posedge clk) begin
    if (reset) begin
      u1_valid <= 1'b0;
    end else begin
      u1_valid <= update_start;
    end
  end

  always_ff @(posedge clk) begin
    u1_mean_step      <= 21'((held_mean_total + mean_bias) >>> shift);
    u1_square_scaled  <= $signed({2'b0, square_total, 8'b0});
    u1_variance_count <= 46'($signed({1'b0, 32'(held_variance) * 32'(held_count_total)}));
  end

  logic               u2_valid;
  logic signed [21:0] u2_mean;
  logic signed [45:0] u2_difference;

  always_ff @(posedge clk) begin
    if (reset) begin
      u2_valid <= 1'b0;
    end else begin
      u2_valid <= u1_valid;
    end
  end

  always_ff @(posedge clk) begin
    u2_mean       <= 22'(held_mean) + 22'(u1_mean_step);
    u2_difference <= u1_square_scaled - u1_variance_count;
  end

  logic               u3_valid;
  logic signed [21:0] u3_mean;
  logic signed [45:0] u3_variance_step;

  always_ff @(posedge clk) begin
    if (reset) begin
      u3_valid <= 1'b0;
    end else begin
      u3_valid <= u2_valid;
    end
  end

  always_ff @(posedge clk) begin
    u3_mean          <= u2_mean;
    u3_variance_step <= (u2_difference + variance_bias) >>> shift;
  end

  logic signed [46:0] variance_next;

  assign variance_next = 47'($signed({1'b0, held_variance})) + 47'(u3_variance_step);

  // Clamped mu' and v', waiting for the trial's event flag
  logic          update_pending;
  box_mean_t     next_mean;
  box_variance_t next_variance;

  always_ff @(posedge clk) begin
    if (reset) begin
      update_pending <= 1'b0;
    end else if (u3_valid) begin
      update_pending <= 1'b1;
    end else if (event_valid) begin
      update_pending <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (u3_valid) begin
      if (u3_mean > 22'sd32767) begin
        next_mean <= 16'sd32767;
      end else if (u3_mean < -22'sd32768) begin
        next_mean <= -16'sd32768;
      end else begin
        next_mean <= 16'(u3_mean);
      end
      if (variance_next > 47'sd65535) begin
        next_variance <= 16'hFFFF;
      end else if (variance_next < 47'(VARIANCE_MIN)) begin
        next_variance <= 16'(VARIANCE_MIN);
      end else begin
        next_variance <= 16'($unsigned(variance_next));
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Entry write: hold the statistics of a trial with an event
  // ---------------------------------------------------------------------------
  logic hold_entry;

  assign hold_entry = trial_event && held_hold < cfg_search[held_bank].detect.hold_limit;

  always_ff @(posedge clk) begin
    if (reset) begin
      write <= 1'b0;
    end else begin
      write <= event_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (event_valid) begin
      write_beam  <= held_beam;
      write_trial <= held_trial;
      if (hold_entry) begin
        write_mean     <= held_mean;
        write_variance <= held_variance;
        write_hold     <= held_hold + 1'b1;
      end else begin
        write_mean     <= next_mean;
        write_variance <= next_variance;
        write_hold     <= '0;
      end
    end
  end

endmodule
