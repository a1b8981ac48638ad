// =============================================================================
// pmt_box.sv : boxcar filters, baseline and S/N per trial
// =============================================================================

module pmt_box
  import pmt_pkg::*;
(
    input  logic                  clk,
    input  logic                  reset,
    input  pmt_pkg::cfg_search_t  cfg_search[2],
           pmt_fine_if.sink       fine,
           pmt_box_if.source      box,
           pmt_count_if.source    count,
           pmt_log_if.source      log,
           pmt_scrub_if.responder scrub,
    output logic                  cleared
);

  // Ports closed by reset follow it one cycle later from this flop, so that
  // no output depends on the reset input through logic
  logic reset_held;

  always_ff @(posedge clk) begin
    reset_held <= reset;
  end

  localparam int SNR_LATENCY = 9;
  localparam int SELECT_LATENCY = 2;
  localparam int RESULT_LATENCY = SNR_LATENCY + SELECT_LATENCY;
  localparam int OUTPUT_DEPTH = 24;
  localparam int OUTSTANDING_W = $clog2(OUTPUT_DEPTH + 1);
  localparam int LOG_DEPTH = 4;
  localparam int COUNTERS = 4;
  localparam int CONTEXTS = 4;
  localparam int TAIL_SAMPLES = 16;
  localparam int SLOT_W = $clog2(CONTEXTS);
  localparam int TAG_W = SLOT_W + 1;
  localparam fine_trial_t LAST_TRIAL = fine_trial_t'(NUM_FINE_TRIALS - 1);
  localparam sample_index_t LAST_SAMPLE = sample_index_t'(BLOCK_SPECTRA - 1);

  typedef struct packed {
    beam_t                 beam;
    block_t                block;
    logic                  bank;
    logic                  epoch_start;
    fine_trial_t           trial;
    sample_index_t sample;
    fine_sample_t          value;
    logic                  first;
    logic                  last;
  } fine_entry_t;

  typedef struct packed {
    logic [TAG_W-1:0]      tag;
    sample_index_t sample;
    logic                  first;
    logic                  last;
  } meta_t;

  // ---------------------------------------------------------------------------
  // Input queue and sample clean-up
  // ---------------------------------------------------------------------------
  fine_entry_t        fine_entry;
  fine_entry_t        head;
  logic               head_valid;
  logic               pop;
  logic         [1:0] input_count;
  fine_sample_t       head_sample;
  logic               head_bad;

  assign fine_entry = '{
          beam: fine.beam,
          block: fine.block,
          bank: fine.bank,
          epoch_start: fine.epoch_start,
          trial: fine.trial,
          sample : fine.sample,
          value: fine.value,
          first: fine.first,
          last: fine.last
      };

  pmt_sync_fifo #(
      .WIDTH($bits(fine_entry_t)),
      .DEPTH(2)
  ) u_input_queue (
      .clk      (clk),
      .reset    (reset),
      .in_valid (fine.valid && !reset_held),
      // Room is taken from the count, for the ready flop
      /* verilator lint_off PINCONNECTEMPTY */
      .in_ready (),
      /* verilator lint_on PINCONNECTEMPTY */
      .in_data  (fine_entry),
      .out_valid(head_valid),
      .out_ready(pop),
      .out_data (head),
      .count    (input_count)
  );

  // Ready leaves from a flop set from the next queue count, with the timing
  // of the queue's own room
  logic [1:0] input_count_next;

  assign input_count_next = input_count + 2'(fine.valid && fine.ready) - 2'(head_valid && pop);

  always_ff @(posedge clk) begin
    if (reset) begin
      fine.ready <= 1'b0;
    end else begin
      fine.ready <= input_count_next != 2'd2;
    end
  end

  assign head_bad = head.value.invalid || (int'(head.value.count) > NUM_CHANNELS);
  assign head_sample = head_bad ? '{invalid: 1'b1, count: '0, sum: '0} : head.value;

  // ---------------------------------------------------------------------------
  // Per-beam history state
  // ---------------------------------------------------------------------------
  logic          [                       1:0] beam_age          [     NUM_BEAMS];
  logic                                       beam_newer        [     NUM_BEAMS];
  logic                                       beam_seen         [     NUM_BEAMS];

  // Context of the trial being processed, taken from its prefetch
  logic                                       active_bank;
  logic          [                       1:0] active_age;
  logic                                       active_newer;
  box_mean_t                                  active_mean;
  box_variance_t                              active_variance;
  box_hold_t                                  active_hold;

  // ---------------------------------------------------------------------------
  // Prefetch control
  // ---------------------------------------------------------------------------
  logic                                       prefetch_busy;
  logic                                       prefetch_ready;
  beam_t                                      ready_beam;
  fine_trial_t                                ready_trial;
  logic                                       ready_first;
  logic                                       ready_bank;
  logic          [                       1:0] ready_age;
  logic                                       ready_newer;
  fine_sample_t                               loaded_tail       [  TAIL_SAMPLES];
  logic                                       loaded_lost;
  logic                                       ready_copy;
  logic                                       stream_ready;
  logic                                       stream_copy;
  logic                                       copy_read;
  logic          [                       4:0] copy_read_address;
  logic          [4*$bits(fine_sample_t)-1:0] copy_read_data;
  logic                                       copy_read_lost;
  box_sum_t                                   loaded_sum        [NUM_BOX_WIDTHS];
  box_count_t                                 loaded_count      [NUM_BOX_WIDTHS];
  box_bad_t                                   loaded_bad        [NUM_BOX_WIDTHS];
  box_mean_t                                  loaded_mean;
  box_variance_t                              loaded_variance;
  box_hold_t                                  loaded_hold;

  logic                                       trial_start;
  logic                                       prefetch_match;
  logic                                       credit_ok;
  logic                                       log_room;
  logic                                       start_next;
  logic                                       start_head;
  logic                                       discard;
  logic                                       start;
  fine_trial_t                                start_trial;
  logic                                       start_first;
  logic                                       start_bank;
  logic          [                       1:0] start_age;
  logic                                       start_newer;
  logic          [                       1:0] head_age;
  logic          [         OUTSTANDING_W-1:0] outstanding;
  logic          [         OUTSTANDING_W-1:0] output_count;
  logic                                       context_ready;
  logic          [                 TAG_W-1:0] head_tag;
  logic          [   $clog2(LOG_DEPTH+1)-1:0] log_count;

  assign trial_start = head.sample == '0;
  assign prefetch_match = prefetch_ready && ready_beam == head.beam && ready_trial == head.trial &&
                          ready_first == head.first;
  assign credit_ok = int'(outstanding) < OUTPUT_DEPTH;
  assign log_room = int'(log_count) <= LOG_DEPTH - 2;

  assign pop = head_valid && credit_ok && context_ready &&
               (head.sample[1:0] != 2'd0 || stream_ready) &&
               (!trial_start || (prefetch_match && log_room));

  // Next trial of the same beam-block while this one streams in
  assign start_next = pop && trial_start && head.trial != LAST_TRIAL;

  // First trial of a beam-block, or recovery after an unexpected trial
  assign start_head = !prefetch_busy && !prefetch_ready && head_valid && trial_start && log_room;
  assign discard = prefetch_ready && head_valid && trial_start && !prefetch_match;

  assign head_age = (head.epoch_start || !beam_seen[head.beam]) ? 2'd0 : beam_age[head.beam];

  always_comb begin
    start       = start_next || start_head;
    start_trial = start_next ? head.trial + 1'b1 : head.trial;
    start_first = start_next ? 1'b0 : head.first;
    if (start_next) begin
      start_bank  = ready_bank;
      start_age   = ready_age;
      start_newer = ready_newer;
    end else if (head.first) begin
      start_bank  = head.bank;
      start_age   = head_age;
      start_newer = beam_newer[head.beam];
    end else begin
      start_bank  = active_bank;
      start_age   = active_age;
      start_newer = active_newer;
    end
  end

  // ---------------------------------------------------------------------------
  // History and statistics memories
  // ---------------------------------------------------------------------------
  // Sample stage, one cycle after the sample is taken
  logic                 sample_valid;
  meta_t                sample_meta;
  beam_t                sample_beam;
  fine_trial_t          sample_trial;
  logic                 sample_bank;
  fine_sample_t         sample_value;
  box_mean_t            sample_mean;
  box_variance_t        sample_variance;
  box_hold_t            sample_hold;
  logic                 sample_half;

  logic                 statistics_write;
  beam_t                statistics_write_beam;
  fine_trial_t          statistics_write_trial;
  box_mean_t            statistics_write_mean;
  box_variance_t        statistics_write_variance;
  box_hold_t            statistics_write_hold;
  logic                 history_lost;
  logic                 statistics_lost;
  beam_t                lost_beam;
  logic          [15:0] lost_block;
  fine_trial_t          lost_trial;
  scrub_count_t         ecc_corrected;
  scrub_count_t         ecc_uncorrectable;
  scrub_count_t         output_corrected;
  scrub_count_t         output_uncorrectable;
  logic                 history_cleared;
  logic                 output_cleared;

  pmt_box_history u_history (
      .clk                      (clk),
      .reset                    (reset),
      .cfg_search               (cfg_search),
      .start                    (start),
      .start_beam               (head.beam),
      .start_block              (head.block[15:0]),
      .start_trial              (start_trial),
      .start_first              (start_first),
      .start_bank               (start_bank),
      .start_age                (start_age),
      .start_newer_half         (start_newer),
      .start_copy               (!stream_copy),
      .busy                     (prefetch_busy),
      .ready                    (prefetch_ready),
      .release_trial            ((pop && trial_start) || discard),
      .ready_beam               (ready_beam),
      .ready_trial              (ready_trial),
      .ready_first              (ready_first),
      .ready_bank               (ready_bank),
      .ready_age                (ready_age),
      .ready_newer_half         (ready_newer),
      .ready_copy               (ready_copy),
      .ready_lost               (loaded_lost),
      .tail                     (loaded_tail),
      .initial_sum              (loaded_sum),
      .initial_count            (loaded_count),
      .initial_bad              (loaded_bad),
      .mean                     (loaded_mean),
      .variance                 (loaded_variance),
      .hold                     (loaded_hold),
      .sample_valid             (sample_valid),
      .sample_beam              (sample_beam),
      .sample_trial             (sample_trial),
      .sample_half              (sample_half),
      .sample_index             (sample_meta.sample),
      .sample_value             (sample_value),
      .copy_read                (copy_read),
      .copy_read_address        (copy_read_address),
      .copy_read_data           (copy_read_data),
      .copy_read_lost           (copy_read_lost),
      .statistics_write         (statistics_write),
      .statistics_write_beam    (statistics_write_beam),
      .statistics_write_trial   (statistics_write_trial),
      .statistics_write_mean    (statistics_write_mean),
      .statistics_write_variance(statistics_write_variance),
      .statistics_write_hold    (statistics_write_hold),
      .history_lost             (history_lost),
      .statistics_lost          (statistics_lost),
      .lost_beam                (lost_beam),
      .lost_block               (lost_block),
      .lost_trial               (lost_trial),
      .scrub_tick               (scrub.tick),
      .ecc_corrected            (ecc_corrected),
      .ecc_uncorrectable        (ecc_uncorrectable),
      .cleared                  (history_cleared)
  );

  assign scrub.corrected     = ecc_corrected + output_corrected;
  assign scrub.uncorrectable = ecc_uncorrectable + output_uncorrectable;
  assign cleared             = history_cleared && output_cleared;

  // ---------------------------------------------------------------------------
  // Trial context and per-beam state
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (reset) begin
      active_bank  <= 1'b0;
      active_age   <= 2'd0;
      active_newer <= 1'b0;
    end else if (pop && trial_start) begin
      active_bank  <= ready_bank;
      active_age   <= ready_age;
      active_newer <= ready_newer;
    end
  end

  always_ff @(posedge clk) begin
    if (pop && trial_start) begin
      active_mean     <= loaded_mean;
      active_variance <= loaded_variance;
      active_hold     <= loaded_hold;
    end
  end

  always_ff @(posedge clk) begin
    if (reset) begin
      for (int b = 0; b < NUM_BEAMS; b++) begin
        beam_age[b]   <= 2'd0;
        beam_newer[b] <= 1'b0;
        beam_seen[b]  <= 1'b0;
      end
    end else if (pop && head.last) begin
      beam_age[head.beam]   <= (active_age == 2'd2) ? 2'd2 : active_age + 1'b1;
      beam_newer[head.beam] <= !active_newer;
      beam_seen[head.beam]  <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Running box sums
  // ---------------------------------------------------------------------------
  box_sum_t   box_sum  [NUM_BOX_WIDTHS];
  box_count_t box_count[NUM_BOX_WIDTHS];
  box_bad_t   box_bad  [NUM_BOX_WIDTHS];

  pmt_box_window #(
      .TAIL_SAMPLES(TAIL_SAMPLES)
  ) u_window (
      .clk              (clk),
      .reset            (reset),
      .advance          (pop),
      .load             (trial_start),
      .sample           (head_sample),
      .sample_position  (head.sample[1:0]),
      .load_tail        (loaded_tail),
      .load_lost        (loaded_lost),
      .load_sum         (loaded_sum),
      .load_count       (loaded_count),
      .load_bad         (loaded_bad),
      .box_sum          (box_sum),
      .box_count        (box_count),
      .box_bad          (box_bad),
      .prefetch_ready   (prefetch_ready),
      .ready_copy       (ready_copy),
      .flush            (discard),
      .stream_ready     (stream_ready),
      .stream_copy      (stream_copy),
      .copy_read        (copy_read),
      .copy_read_address(copy_read_address),
      .copy_read_data   (copy_read_data),
      .copy_read_lost   (copy_read_lost)
  );

  // Sample stage, aligned with the running sums. The detection fraction is
  // taken here so that the S/N lanes see only registered inputs.
  logic [FRACTION_W-1:0] sample_min_fraction;

  always_ff @(posedge clk) begin
    if (reset) begin
      sample_valid <= 1'b0;
    end else begin
      sample_valid <= pop;
    end
  end

  always_ff @(posedge clk) begin
    if (pop) begin
      sample_meta <= '{tag: head_tag, sample : head.sample, first: head.first, last: head.last};
      sample_beam <= head.beam;
      sample_trial <= head.trial;
      sample_bank <= head.bank;
      sample_value <= head_sample;
      sample_mean <= trial_start ? loaded_mean : active_mean;
      sample_variance <= trial_start ? loaded_variance : active_variance;
      sample_hold <= trial_start ? loaded_hold : active_hold;
      sample_half <= trial_start ? !ready_newer : !active_newer;
      sample_min_fraction <= cfg_search[head.bank].detect.min_valid_fraction;
    end
  end

  // ---------------------------------------------------------------------------
  // Baseline and variance update
  // ---------------------------------------------------------------------------
  logic  invalid_trial;
  beam_t invalid_beam;
  logic  event_valid;
  logic  trial_event;

  pmt_box_stats u_stats (
      .clk           (clk),
      .reset         (reset),
      .cfg_search    (cfg_search),
      .in_valid      (sample_valid),
      .sample        (sample_value),
      .sample_index  (sample_meta.sample),
      .beam          (sample_beam),
      .trial         (sample_trial),
      .bank          (sample_bank),
      .mean          (sample_mean),
      .variance      (sample_variance),
      .hold          (sample_hold),
      .event_valid   (event_valid),
      .trial_event   (trial_event),
      .write         (statistics_write),
      .write_beam    (statistics_write_beam),
      .write_trial   (statistics_write_trial),
      .write_mean    (statistics_write_mean),
      .write_variance(statistics_write_variance),
      .write_hold    (statistics_write_hold),
      .invalid_trial (invalid_trial),
      .invalid_beam  (invalid_beam)
  );

  // ---------------------------------------------------------------------------
  // S/N of every width, then the best one
  // ---------------------------------------------------------------------------
  logic                  snr_valid    [NUM_BOX_WIDTHS];
  logic                  snr_box_valid[NUM_BOX_WIDTHS];
  snr_t                  snr_value    [NUM_BOX_WIDTHS];
  logic [FRACTION_W-1:0] snr_fraction [NUM_BOX_WIDTHS];

  for (genvar i = 0; i < NUM_BOX_WIDTHS; i++) begin : g_width
    pmt_box_snr #(
        .WIDTH_INDEX(i)
    ) u_snr (
        .clk          (clk),
        .reset        (reset),
        .in_valid     (sample_valid),
        .box_sum      (box_sum[i][14+i:0]),
        .box_count    (box_count[i][i+$clog2(NUM_CHANNELS):0]),
        .box_bad      (box_bad[i]),
        .mean         (sample_mean),
        .variance     (sample_variance),
        .min_fraction (sample_min_fraction),
        .out_valid    (snr_valid[i]),
        .out_box_valid(snr_box_valid[i]),
        .out_snr      (snr_value[i]),
        .out_fraction (snr_fraction[i])
    );
  end

  logic                          best_valid;
  logic                          best_snr_valid;
  width_index_t                  best_width_index;
  snr_t                          best_snr;
  logic         [FRACTION_W-1:0] best_fraction;

  pmt_box_select u_select (
      .clk            (clk),
      .reset          (reset),
      .in_valid       (snr_valid[0]),
      .box_valid      (snr_box_valid),
      .box_snr        (snr_value),
      .box_fraction   (snr_fraction),
      .out_valid      (best_valid),
      .out_snr_valid  (best_snr_valid),
      .out_width_index(best_width_index),
      .out_snr        (best_snr),
      .out_fraction   (best_fraction)
  );

  // Sample fields follow the arithmetic
  meta_t meta_delay[RESULT_LATENCY];

  always_ff @(posedge clk) begin
    meta_delay[0] <= sample_meta;
    for (int k = 1; k < RESULT_LATENCY; k++) begin
      meta_delay[k] <= meta_delay[k-1];
    end
  end

  // ---------------------------------------------------------------------------
  // Events of the trial, for the statistics hold
  // ---------------------------------------------------------------------------
  meta_t       result_meta;
  beam_t       result_beam;
  fine_trial_t result_trial;
  logic        result_bank;
  logic        result_event;

  assign result_meta = meta_delay[RESULT_LATENCY-1];
  assign result_event = best_snr_valid &&
      best_snr >= cfg_search[result_bank].detect.candidate_threshold;

  always_ff @(posedge clk) begin
    if (reset) begin
      event_valid <= 1'b0;
    end else begin
      event_valid <= best_valid && result_meta.sample == LAST_SAMPLE;
    end
  end

  always_ff @(posedge clk) begin
    if (best_valid) begin
      trial_event <= (result_meta.sample != '0 && trial_event) || result_event;
    end
  end

  // ---------------------------------------------------------------------------
  // Result queue with credits for every sample in flight
  // ---------------------------------------------------------------------------
  logic output_pop;

  pmt_box_output #(
      .CONTEXTS    (CONTEXTS),
      .OUTPUT_DEPTH(OUTPUT_DEPTH)
  ) u_output (
      .clk               (clk),
      .reset             (reset),
      .pop               (pop),
      .head_beam         (head.beam),
      .head_block        (head.block),
      .head_bank         (head.bank),
      .head_epoch_start  (head.epoch_start),
      .head_trial        (head.trial),
      .context_ready     (context_ready),
      .head_tag          (head_tag),
      .result_valid      (best_valid),
      .result_tag        (result_meta.tag),
      .result_sample     (result_meta.sample),
      .result_first      (result_meta.first),
      .result_last       (result_meta.last),
      .result_snr_valid  (best_snr_valid),
      .result_width_index(best_width_index),
      .result_snr        (best_snr),
      .result_fraction   (best_fraction),
      .result_beam       (result_beam),
      .result_trial      (result_trial),
      .result_bank       (result_bank),
      .output_pop        (output_pop),
      .queued            (output_count),
      .box               (box),
      .scrub_tick        (scrub.tick),
      .ecc_corrected     (output_corrected),
      .ecc_uncorrectable (output_uncorrectable),
      .cleared           (output_cleared)
  );

  always_ff @(posedge clk) begin
    if (reset) begin
      outstanding <= '0;
    end else begin
      outstanding <= outstanding + OUTSTANDING_W'(pop) - OUTSTANDING_W'(output_pop);
    end
  end

  // ---------------------------------------------------------------------------
  // Counters and error log
  // ---------------------------------------------------------------------------
  pmt_box_report #(
      .LOG_DEPTH(LOG_DEPTH),
      .COUNTERS (COUNTERS)
  ) u_report (
      .clk            (clk),
      .reset          (reset),
      .history_lost   (history_lost),
      .statistics_lost(statistics_lost),
      .lost_beam      (lost_beam),
      .lost_block     (lost_block),
      .lost_trial     (lost_trial),
      .invalid_trial  (invalid_trial),
      .invalid_beam   (invalid_beam),
      .epoch_start    (pop && trial_start && head.first && ready_age == 2'd0),
      .epoch_beam     (head.beam),
      .count          (count),
      .log            (log),
      .log_count      (log_count)
  );

endmodule
