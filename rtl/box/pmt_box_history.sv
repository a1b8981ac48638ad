// =============================================================================
// pmt_box_history.sv : boxcar history and statistics memories
// =============================================================================

module pmt_box_history
  import pmt_pkg::*;
#(
    parameter  int TAIL_SAMPLES = 16,
    localparam int COPY_ADDR_W  = 5
) (
    input logic        clk,
    input logic        reset,
    input cfg_search_t cfg_search[2],

    // Prefetch request
    input  logic               start,
    input  beam_t              start_beam,
    input  logic        [15:0] start_block,
    input  fine_trial_t        start_trial,
    input  logic               start_first,
    input  logic               start_bank,
    input  logic        [ 1:0] start_age,
    input  logic               start_newer_half,
    input  logic               start_copy,
    output logic               busy,
    output logic               ready,
    input  logic               release_trial,

    // Prefetched trial
    output beam_t               ready_beam,
    output fine_trial_t         ready_trial,
    output logic                ready_first,
    output logic                ready_bank,
    output logic          [1:0] ready_age,
    output logic                ready_newer_half,
    output logic                ready_copy,
    output logic                ready_lost,
    output fine_sample_t        tail            [  TAIL_SAMPLES],
    output box_sum_t            initial_sum     [NUM_BOX_WIDTHS],
    output box_count_t          initial_count   [NUM_BOX_WIDTHS],
    output box_bad_t            initial_bad     [NUM_BOX_WIDTHS],
    output box_mean_t           mean,
    output box_variance_t       variance,
    output box_hold_t           hold,

    // Samples of the current block, written four to a word
    input logic          sample_valid,
    input beam_t         sample_beam,
    input fine_trial_t   sample_trial,
    input logic          sample_half,
    input sample_index_t sample_index,
    input fine_sample_t  sample_value,

    // Statistics write
    input logic          statistics_write,
    input beam_t         statistics_write_beam,
    input fine_trial_t   statistics_write_trial,
    input box_mean_t     statistics_write_mean,
    input box_variance_t statistics_write_variance,
    input box_hold_t     statistics_write_hold,

    // Trial copy read, one word of four samples
    input  logic                              copy_read,
    input  logic [           COPY_ADDR_W-1:0] copy_read_address,
    output logic [4*$bits(fine_sample_t)-1:0] copy_read_data,
    output logic                              copy_read_lost,

    // Double-bit error reports, one cycle each
    output logic               history_lost,
    output logic               statistics_lost,
    output beam_t              lost_beam,
    output logic        [15:0] lost_block,
    output fine_trial_t        lost_trial,

    // Scrub pacing and ECC reports
    input logic scrub_tick,
    output pmt_pkg::scrub_count_t ecc_corrected,
    output pmt_pkg::scrub_count_t ecc_uncorrectable,
    output logic cleared
);

  localparam int WORD_SAMPLES = 4;
  localparam int SAMPLE_W = $bits(fine_sample_t);
  localparam int HISTORY_DATA_W = WORD_SAMPLES * SAMPLE_W;
  localparam int HISTORY_ADDR_W = BEAM_W + FINE_TRIAL_W + 4;
  localparam int HISTORY_DEPTH = 1 << HISTORY_ADDR_W;
  localparam int STATISTICS_ADDR_W = BEAM_W + FINE_TRIAL_W;
  localparam int STATISTICS_DEPTH = 1 << STATISTICS_ADDR_W;
  localparam int STATISTICS_DATA_W = $bits(box_hold_t) + 32;
  localparam int READS = 16;
  localparam int COPY_DEPTH = 1 << COPY_ADDR_W;

  localparam fine_sample_t LOST_SAMPLE = '{invalid: 1'b1, count: '0, sum: '0};

  // ---------------------------------------------------------------------------
  // Request latch and read issue
  // ---------------------------------------------------------------------------
  logic        [ 4:0] issue_index;
  logic               issuing;
  logic        [ 3:0] read_index;
  logic               half_used;
  logic               read_half;
  beam_t              request_beam;
  logic        [15:0] request_block;
  fine_trial_t        request_trial;
  logic               request_first;
  logic               request_bank;
  logic        [ 1:0] request_age;
  logic               request_newer_half;
  logic               request_copy;
  logic               complete;

  logic               fetching;
  logic               clearing;

  assign busy       = fetching || clearing;
  assign cleared    = !clearing;
  assign issuing    = fetching && !issue_index[4];
  assign read_index = issue_index[3:0];
  assign read_half  = read_index[3] ? !request_newer_half : request_newer_half;
  assign half_used  = read_index[3] ? (request_age == 2'd2) : (request_age != 2'd0);

  always_ff @(posedge clk) begin
    if (reset) begin
      fetching    <= 1'b0;
      ready       <= 1'b0;
      issue_index <= '0;
    end else begin
      if (start) begin
        fetching    <= 1'b1;
        issue_index <= '0;
      end else if (issuing) begin
        issue_index <= issue_index + 1'b1;
      end
      if (complete) begin
        fetching <= 1'b0;
        ready    <= 1'b1;
      end else if (release_trial) begin
        ready <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      request_beam       <= start_beam;
      request_block      <= start_block;
      request_trial      <= start_trial;
      request_first      <= start_first;
      request_bank       <= start_bank;
      request_age        <= start_age;
      request_newer_half <= start_newer_half;
      request_copy       <= start_copy;
    end
  end

  assign ready_beam       = request_beam;
  assign ready_trial      = request_trial;
  assign ready_first      = request_first;
  assign ready_bank       = request_bank;
  assign ready_age        = request_age;
  assign ready_newer_half = request_newer_half;
  assign ready_copy       = request_copy;

  // ---------------------------------------------------------------------------
  // Clear after reset, statistics in the first words of the history sweep
  // ---------------------------------------------------------------------------
  logic [HISTORY_ADDR_W-1:0] clear_address;
  logic                      statistics_clear;
  logic                      copy_clear;

  always_ff @(posedge clk) begin
    if (reset) begin
      clearing      <= 1'b1;
      clear_address <= '0;
    end else if (clearing) begin
      clear_address <= clear_address + 1'b1;
      if (clear_address == '1) begin
        clearing <= 1'b0;
      end
    end
  end

  assign statistics_clear = clearing && clear_address < HISTORY_ADDR_W'(STATISTICS_DEPTH);
  assign copy_clear = clearing && clear_address < HISTORY_ADDR_W'(COPY_DEPTH);

  // ---------------------------------------------------------------------------
  // History writes, four samples per word
  // ---------------------------------------------------------------------------
  logic               history_write;
  beam_t              history_write_beam;
  fine_trial_t        history_write_trial;
  logic               history_write_half;
  logic         [2:0] history_write_word;
  fine_sample_t       history_write_samples[  WORD_SAMPLES];
  fine_sample_t       word_buffer          [WORD_SAMPLES-1];

  always_ff @(posedge clk) begin
    if (sample_valid && sample_index[1:0] != 2'd3) begin
      word_buffer[sample_index[1:0]] <= sample_value;
    end
  end

  always_ff @(posedge clk) begin
    if (reset) begin
      history_write <= 1'b0;
    end else begin
      history_write <= sample_valid && sample_index[1:0] == 2'd3;
    end
  end

  always_ff @(posedge clk) begin
    history_write_beam       <= sample_beam;
    history_write_trial      <= sample_trial;
    history_write_half       <= sample_half;
    history_write_word       <= sample_index[4:2];
    history_write_samples[0] <= word_buffer[0];
    history_write_samples[1] <= word_buffer[1];
    history_write_samples[2] <= word_buffer[2];
    history_write_samples[3] <= sample_value;
  end

  // ---------------------------------------------------------------------------
  // Memories
  // ---------------------------------------------------------------------------
  logic [HISTORY_DATA_W-1:0] history_read_data;
  logic                      history_read_corrected;
  logic                      history_read_uncorrectable;
  logic                      history_scrub_corrected;
  logic                      history_scrub_uncorrectable;
  logic [HISTORY_DATA_W-1:0] history_write_data;

  always_comb begin
    for (int i = 0; i < WORD_SAMPLES; i++) begin
      history_write_data[i*SAMPLE_W+:SAMPLE_W] = history_write_samples[i];
    end
  end

  pmt_ecc_ram #(
      .DATA_W(HISTORY_DATA_W),
      .DEPTH (HISTORY_DEPTH)
  ) u_history_ram (
      .clk(clk),
      .reset(reset),
      .write_enable(history_write || clearing),
      .write_address(clearing ? clear_address : {
        history_write_beam, history_write_trial, history_write_half, history_write_word
      }),
      .write_data(clearing ? '0 : history_write_data),
      .read_enable(issuing && half_used),
      .read_address({request_beam, request_trial, read_half, ~read_index[2:0]}),
      .read_data(history_read_data),
      .read_corrected(history_read_corrected),
      .read_uncorrectable(history_read_uncorrectable),
      .scrub_tick(scrub_tick),
      .scrub_corrected(history_scrub_corrected),
      .scrub_uncorrectable(history_scrub_uncorrectable)
  );

  logic [STATISTICS_DATA_W-1:0] statistics_read_data;
  logic                         statistics_read_corrected;
  logic                         statistics_read_uncorrectable;
  logic                         statistics_scrub_corrected;
  logic                         statistics_scrub_uncorrectable;

  pmt_ecc_ram #(
      .DATA_W(STATISTICS_DATA_W),
      .DEPTH (STATISTICS_DEPTH)
  ) u_statistics_ram (
      .clk(clk),
      .reset(reset),
      .write_enable(statistics_write || statistics_clear),
      .write_address      (statistics_clear ? STATISTICS_ADDR_W'(clear_address) :
                                              {statistics_write_beam, statistics_write_trial}),
      .write_data(statistics_clear ? '0 : {
        statistics_write_hold, statistics_write_mean, statistics_write_variance
      }),
      .read_enable(issuing && read_index == '0 && request_age != 2'd0),
      .read_address({request_beam, request_trial}),
      .read_data(statistics_read_data),
      .read_corrected(statistics_read_corrected),
      .read_uncorrectable(statistics_read_uncorrectable),
      .scrub_tick(scrub_tick),
      .scrub_corrected(statistics_scrub_corrected),
      .scrub_uncorrectable(statistics_scrub_uncorrectable)
  );

  // ---------------------------------------------------------------------------
  // Read return: shift in four samples, newest first
  // ---------------------------------------------------------------------------
  logic                return_valid;
  logic          [3:0] return_index;
  logic                return_used;
  fine_sample_t        word_samples    [WORD_SAMPLES];
  logic                word_lost;
  fine_sample_t        tail_buffer     [TAIL_SAMPLES];
  logic                lost_flag;
  box_mean_t           mean_buffer;
  box_variance_t       variance_buffer;
  box_hold_t           hold_buffer;
  box_mean_t           reset_mean;
  box_variance_t       reset_variance;

  always_ff @(posedge clk) begin
    if (reset) begin
      return_valid <= 1'b0;
    end else begin
      return_valid <= issuing;
    end
  end

  always_ff @(posedge clk) begin
    return_index <= read_index;
    return_used  <= half_used;
  end

  always_comb begin
    for (int i = 0; i < WORD_SAMPLES; i++) begin
      word_samples[i] = return_used ? fine_sample_t'(history_read_data[i*SAMPLE_W+:SAMPLE_W]) : '0;
    end
  end

  assign word_lost = return_used && history_read_uncorrectable;

  // The newest words arrive first and also fill the tail for the narrow boxes
  always_ff @(posedge clk) begin
    if (return_valid && int'(return_index) < TAIL_SAMPLES / WORD_SAMPLES) begin
      for (int j = 0; j < TAIL_SAMPLES - WORD_SAMPLES; j++) begin
        tail_buffer[j] <= tail_buffer[j+WORD_SAMPLES];
      end
      for (int i = 0; i < WORD_SAMPLES; i++) begin
        tail_buffer[TAIL_SAMPLES-1-i] <= word_samples[i];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Trial copy: every word of the prefetch, read back as two streams
  // ---------------------------------------------------------------------------
  // Word p holds history samples 4p to 4p + 3, oldest first. The prefetch
  // writes the half that the trial in progress does not read.
  logic [HISTORY_DATA_W-1:0] copy_write_data;
  logic                      copy_read_corrected;
  logic                      copy_scrub_corrected;
  logic                      copy_scrub_uncorrectable;

  always_comb begin
    for (int i = 0; i < WORD_SAMPLES; i++) begin
      copy_write_data[i*SAMPLE_W+:SAMPLE_W] = word_samples[i];
    end
  end

  pmt_ecc_ram #(
      .DATA_W        (HISTORY_DATA_W),
      .DEPTH         (COPY_DEPTH),
      .MACRO_MIN_BITS(0)
  ) u_copy_ram (
      .clk(clk),
      .reset(reset),
      .write_enable(return_valid || copy_clear),
      .write_address(copy_clear ? COPY_ADDR_W'(clear_address) : {request_copy, ~return_index}),
      .write_data(copy_clear ? '0 : copy_write_data),
      .read_enable(copy_read),
      .read_address(copy_read_address),
      .read_data(copy_read_data),
      .read_corrected(copy_read_corrected),
      .read_uncorrectable(copy_read_lost),
      .scrub_tick(scrub_tick),
      .scrub_corrected(copy_scrub_corrected),
      .scrub_uncorrectable(copy_scrub_uncorrectable)
  );

  // Statistics entry, or the epoch values
  assign reset_mean = box_mean_t'(cfg_search[request_bank].detect.mean_reset);
  assign reset_variance = (cfg_search[request_bank].detect.variance_reset < 16'(unsigned'(VARIANCE_MIN))) ?
      16'(VARIANCE_MIN) : cfg_search[request_bank].detect.variance_reset;

  always_ff @(posedge clk) begin
    if (return_valid && return_index == '0) begin
      if (request_age == 2'd0 || statistics_read_uncorrectable) begin
        mean_buffer     <= reset_mean;
        variance_buffer <= reset_variance;
        hold_buffer     <= '0;
      end else begin
        {hold_buffer, mean_buffer, variance_buffer} <= statistics_read_data;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (reset) begin
      lost_flag <= 1'b0;
    end else if (return_valid) begin
      lost_flag <= (return_index == '0) ? word_lost : (lost_flag || word_lost);
    end
  end

  // ---------------------------------------------------------------------------
  // Partial sums of each word, then running totals from the newest sample
  // ---------------------------------------------------------------------------
  logic             partial_valid;
  logic       [3:0] partial_index;
  box_sum_t         partial_sum         [             3];
  box_count_t       partial_count       [             3];
  box_bad_t         partial_bad         [             3];
  box_sum_t         total_sum;
  box_count_t       total_count;
  box_bad_t         total_bad;
  box_sum_t         next_sum;
  box_count_t       next_count;
  box_bad_t         next_bad;
  box_sum_t         initial_sum_buffer  [NUM_BOX_WIDTHS];
  box_count_t       initial_count_buffer[NUM_BOX_WIDTHS];
  box_bad_t         initial_bad_buffer  [NUM_BOX_WIDTHS];

  always_ff @(posedge clk) begin
    if (reset) begin
      partial_valid <= 1'b0;
    end else begin
      partial_valid <= return_valid;
    end
  end

  always_ff @(posedge clk) begin
    partial_index <= return_index;
    partial_sum[0] <= box_sum_t'(word_samples[3].sum);
    partial_sum[1] <= box_sum_t'(word_samples[3].sum) + box_sum_t'(word_samples[2].sum);
    partial_sum[2]   <= box_sum_t'(word_samples[3].sum) + box_sum_t'(word_samples[2].sum) +
                        box_sum_t'(word_samples[1].sum) + box_sum_t'(word_samples[0].sum);
    partial_count[0] <= box_count_t'(word_samples[3].count);
    partial_count[1] <= box_count_t'(word_samples[3].count) + box_count_t'(word_samples[2].count);
    partial_count[2] <= box_count_t'(word_samples[3].count) + box_count_t'(word_samples[2].count) +
                        box_count_t'(word_samples[1].count) + box_count_t'(word_samples[0].count);
    partial_bad[0] <= box_bad_t'(word_samples[3].invalid);
    partial_bad[1] <= box_bad_t'(word_samples[3].invalid) + box_bad_t'(word_samples[2].invalid);
    partial_bad[2]   <= box_bad_t'(word_samples[3].invalid) + box_bad_t'(word_samples[2].invalid) +
                        box_bad_t'(word_samples[1].invalid) + box_bad_t'(word_samples[0].invalid);
  end

  assign next_sum   = ((partial_index == '0) ? box_sum_t'(0) : total_sum) + partial_sum[2];
  assign next_count = ((partial_index == '0) ? '0 : total_count) + partial_count[2];
  assign next_bad   = ((partial_index == '0) ? '0 : total_bad) + partial_bad[2];

  always_ff @(posedge clk) begin
    if (partial_valid) begin
      total_sum   <= next_sum;
      total_count <= next_count;
      total_bad   <= next_bad;
      case (partial_index)
        4'd0: begin
          for (int i = 0; i < 3; i++) begin
            initial_sum_buffer[i]   <= partial_sum[i];
            initial_count_buffer[i] <= partial_count[i];
            initial_bad_buffer[i]   <= partial_bad[i];
          end
        end
        4'd1: begin
          initial_sum_buffer[3]   <= next_sum;
          initial_count_buffer[3] <= next_count;
          initial_bad_buffer[3]   <= next_bad;
        end
        4'd3: begin
          initial_sum_buffer[4]   <= next_sum;
          initial_count_buffer[4] <= next_count;
          initial_bad_buffer[4]   <= next_bad;
        end
        4'd7: begin
          initial_sum_buffer[5]   <= next_sum;
          initial_count_buffer[5] <= next_count;
          initial_bad_buffer[5]   <= next_bad;
        end
        4'd15: begin
          initial_sum_buffer[6]   <= next_sum;
          initial_count_buffer[6] <= next_count;
          initial_bad_buffer[6]   <= next_bad;
        end
        default: ;
      endcase
    end
  end

  assign complete = partial_valid && int'(partial_index) == READS - 1;

  // ---------------------------------------------------------------------------
  // Prefetched trial, wholly invalid after a double-bit error
  // ---------------------------------------------------------------------------
  always_comb begin
    for (int j = 0; j < TAIL_SAMPLES; j++) begin
      tail[j] = lost_flag ? LOST_SAMPLE : tail_buffer[j];
    end
    for (int i = 0; i < NUM_BOX_WIDTHS; i++) begin
      initial_sum[i]   = lost_flag ? box_sum_t'(0) : initial_sum_buffer[i];
      initial_count[i] = lost_flag ? '0 : initial_count_buffer[i];
      initial_bad[i]   = lost_flag ? box_bad_t'(1 << i) : initial_bad_buffer[i];
    end
  end

  assign ready_lost = lost_flag;
  assign mean       = mean_buffer;
  assign variance   = variance_buffer;
  assign hold       = hold_buffer;

  // ---------------------------------------------------------------------------
  // Error reports
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (reset) begin
      history_lost    <= 1'b0;
      statistics_lost <= 1'b0;
    end else begin
      history_lost <= complete && lost_flag;
      statistics_lost <= return_valid && return_index == '0 && request_age != 2'd0 &&
                         statistics_read_uncorrectable;
    end
  end

  // Reports of the three RAMs leave one per cycle, so each one counts
  logic [5:0] ecc_fixes;
  logic [5:0] ecc_losses;

  assign ecc_fixes = {
    return_used && history_read_corrected,
    statistics_read_corrected,
    copy_read_corrected,
    history_scrub_corrected,
    statistics_scrub_corrected,
    copy_scrub_corrected
  };
  assign ecc_losses = {
    word_lost,
    statistics_read_uncorrectable,
    copy_read_lost,
    history_scrub_uncorrectable,
    statistics_scrub_uncorrectable,
    copy_scrub_uncorrectable
  };

  pmt_scrub_report #(
      .SOURCES(6)
  ) u_scrub_report (
      .clk             (clk),
      .reset           (reset),
      .corrected_in    (ecc_fixes),
      .uncorrectable_in(ecc_losses),
      .corrected       (ecc_corrected),
      .uncorrectable   (ecc_uncorrectable)
  );

  always_ff @(posedge clk) begin
    lost_beam  <= request_beam;
    lost_block <= request_block;
    lost_trial <= request_trial;
  end

endmodule
