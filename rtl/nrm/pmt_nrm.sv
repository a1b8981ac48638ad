// =============================================================================
// pmt_nrm.sv : spectrum normalization, clipping and zero-DM subtraction
// =============================================================================

module pmt_nrm
  import pmt_pkg::*;
#(
    parameter bit ENABLE_ZERO_DM = 1'b1
) (
    input  logic                  clk,
    input  logic                  reset,
    input  cfg_search_t           cfg_search[2],
           pmt_slot_if.sink       slot,
           pmt_spectrum_if.source spectrum,
           pmt_count_if.source    count,
           pmt_log_if.source      log,
           pmt_scrub_if.responder scrub,
    output logic                  cleared
);

  localparam int WORDS = NUM_CHANNELS / 8;
  localparam int WORD_W = $clog2(WORDS);
  localparam int PAIRS = NUM_CHANNELS / 2;
  localparam int PAIR_W = $clog2(PAIRS);
  localparam int BEATS = NUM_CHANNELS / 32;
  localparam int BEAT_W = $clog2(BEATS);
  localparam int STATS_DEPTH = NUM_BEAMS * PAIRS;
  localparam int STATS_ADDR_W = $clog2(STATS_DEPTH);
  localparam int SUM_W = 18;
  localparam int COUNT_W = 11;
  localparam logic [STATS_ADDR_W-1:0] LAST_ADDRESS = STATS_ADDR_W'(unsigned'(STATS_DEPTH - 1));
  localparam logic [PAIR_W-1:0] LAST_PAIR = PAIR_W'(unsigned'(PAIRS - 1));

  typedef logic [1:0][7:0] pair_bytes_t;

  // ---------------------------------------------------------------------------
  // Control
  // ---------------------------------------------------------------------------
  typedef struct packed {
    beam_t                     beam;
    seq_t                      seq;
    logic                      bank;
    logic                      has_buffer;
    buffer_t                   buffer;
    logic [CHANNEL_BLOCKS-1:0] present;
  } token_t;

  typedef enum logic [2:0] {
    STATE_INIT,
    STATE_IDLE,
    STATE_CLEAR_WAIT,
    STATE_CLEAR,
    STATE_FETCH
  } state_t;

  state_t                    state;
  state_t                    state_next;
  token_t                    token;
  logic                      fill_half;
  logic                      next_fill_half;
  logic                      half_busy      [2];
  logic                      accept;
  logic   [STATS_ADDR_W-1:0] sweep_address;
  logic   [      PAIR_W-1:0] sweep_count;
  logic                      sweep_write;
  logic                      stats_busy;
  logic                      consume_done;

  assign accept      = slot.valid && slot.ready;
  assign sweep_write = (state == STATE_INIT) || (state == STATE_CLEAR);
  assign cleared     = state != STATE_INIT;

  always_comb begin
    state_next = state;
    case (state)
      STATE_INIT: begin
        if (sweep_address == LAST_ADDRESS) begin
          state_next = STATE_IDLE;
        end
      end
      STATE_IDLE: begin
        if (accept) begin
          state_next = slot.token.epoch_start ? STATE_CLEAR_WAIT : STATE_FETCH;
        end
      end
      STATE_CLEAR_WAIT: begin
        if (!stats_busy) begin
          state_next = STATE_CLEAR;
        end
      end
      STATE_CLEAR: begin
        if (sweep_count == LAST_PAIR) begin
          state_next = STATE_FETCH;
        end
      end
      default: begin
        if (consume_done) begin
          state_next = STATE_IDLE;
        end
      end
    endcase
  end

  always_ff @(posedge clk) begin
    if (reset) begin
      state          <= STATE_INIT;
      sweep_address  <= '0;
      sweep_count    <= '0;
      fill_half      <= 1'b0;
      next_fill_half <= 1'b0;
    end else begin
      state <= state_next;
      if (sweep_write) begin
        sweep_address <= sweep_address + 1'b1;
      end
      if (state == STATE_CLEAR) begin
        sweep_count <= sweep_count + 1'b1;
      end
      if (accept) begin
        fill_half      <= next_fill_half;
        next_fill_half <= !next_fill_half;
        sweep_address  <= {slot.token.beam, PAIR_W'(0)};
        sweep_count    <= '0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (accept) begin
      token <= '{
          beam: slot.token.beam,
          seq: slot.token.seq,
          bank: slot.token.bank,
          has_buffer: slot.token.has_buffer,
          buffer: slot.token.buffer,
          present: slot.token.present
      };
    end
  end

  // ---------------------------------------------------------------------------
  // Pool reads
  // ---------------------------------------------------------------------------
  logic              word_loaded;
  logic [       1:0] phase;
  logic [      63:0] word_data;
  logic              word_present;
  logic              word_error;
  logic              word_last;
  logic [WORD_W-1:0] word_index;
  logic              response_corrected;
  logic              response_uncorrectable;

  pmt_nrm_fetch u_fetch (
      .clk                   (clk),
      .reset                 (reset),
      .start                 (accept),
      .active                (state == STATE_FETCH),
      .has_buffer            (token.has_buffer),
      .present               (token.present),
      .buffer                (token.buffer),
      .slot                  (slot),
      .word_loaded           (word_loaded),
      .phase                 (phase),
      .word_data             (word_data),
      .word_present          (word_present),
      .word_error            (word_error),
      .word_last             (word_last),
      .word_index            (word_index),
      .done                  (consume_done),
      .response_corrected    (response_corrected),
      .response_uncorrectable(response_uncorrectable)
  );

  // ---------------------------------------------------------------------------
  // Channel pair register
  // ---------------------------------------------------------------------------
  logic [PAIR_W-1:0] consume_pair;
  logic [       1:0] pair_masked;

  assign consume_pair = {word_index, phase};

  always_comb begin
    for (int lane = 0; lane < 2; lane++) begin
      pair_masked[lane] = cfg_search[token.bank].normalize.channel_mask[{consume_pair, 1'(lane)}];
    end
  end

  logic                    pair_valid;
  beam_t                   pair_beam;
  logic  [PAIR_W-1:0]      pair_index;
  logic                    pair_bank;
  logic  [      15:0]      pair_seq;
  logic  [       1:0][7:0] pair_sample;
  logic  [       1:0]      pair_sample_valid;
  logic                    pair_first;
  logic                    pair_last;
  logic                    pair_half;
  logic                    pair_error;

  always_ff @(posedge clk) begin
    if (reset) begin
      pair_valid <= 1'b0;
    end else begin
      pair_valid <= word_loaded;
    end
  end

  always_ff @(posedge clk) begin
    pair_beam   <= token.beam;
    pair_index  <= consume_pair;
    pair_bank   <= token.bank;
    pair_seq    <= token.seq[15:0];
    pair_sample <= pair_bytes_t'(word_data[{phase, 4'b0000}+:16]);
    for (int lane = 0; lane < 2; lane++) begin
      pair_sample_valid[lane] <= word_present && !word_error && !pair_masked[lane];
    end
    pair_first <= consume_pair == '0;
    pair_last  <= word_last && phase == 2'd3;
    pair_half  <= fill_half;
    pair_error <= word_error;
  end

  // ---------------------------------------------------------------------------
  // Statistics and normalization
  // ---------------------------------------------------------------------------
  logic                    norm_valid;
  logic  [PAIR_W-1:0]      norm_pair;
  logic  [       1:0][7:0] norm_sample;
  logic  [       1:0]      norm_sample_valid;
  logic                    norm_first;
  logic                    norm_last;
  logic                    norm_half;
  logic                    norm_error;
  logic                    norm_uncorrectable;
  logic                    stats_ecc_event;
  beam_t                   stats_ecc_beam;
  logic  [      15:0]      stats_ecc_seq;
  logic  [      15:0]      stats_ecc_channel;
  logic                    stats_scrub_corrected;
  logic                    stats_scrub_uncorrectable;
  logic                    stats_read_corrected;

  pmt_nrm_stats u_stats (
      .clk                (clk),
      .reset              (reset),
      .cfg_search         (cfg_search),
      .in_valid           (pair_valid),
      .in_beam            (pair_beam),
      .in_pair            (pair_index),
      .in_bank            (pair_bank),
      .in_seq             (pair_seq),
      .in_sample          (pair_sample),
      .in_sample_valid    (pair_sample_valid),
      .in_first           (pair_first),
      .in_last            (pair_last),
      .in_half            (pair_half),
      .in_error           (pair_error),
      .sweep_write        (sweep_write),
      .sweep_address      (sweep_address),
      .out_valid          (norm_valid),
      .out_pair           (norm_pair),
      .out_sample         (norm_sample),
      .out_sample_valid   (norm_sample_valid),
      .out_first          (norm_first),
      .out_last           (norm_last),
      .out_half           (norm_half),
      .out_error          (norm_error),
      .out_uncorrectable  (norm_uncorrectable),
      .ecc_event          (stats_ecc_event),
      .ecc_beam           (stats_ecc_beam),
      .ecc_seq            (stats_ecc_seq),
      .ecc_channel        (stats_ecc_channel),
      .busy               (stats_busy),
      .scrub_tick         (scrub.tick),
      .scrub_corrected    (stats_scrub_corrected),
      .scrub_uncorrectable(stats_scrub_uncorrectable),
      .read_corrected     (stats_read_corrected)
  );

  // ---------------------------------------------------------------------------
  // Spectrum buffer fill and zero-DM sums
  // ---------------------------------------------------------------------------
  logic        [      255:0] beat_data;
  logic        [      255:0] beat_next;
  logic                      buffer_write;
  logic        [   BEAT_W:0] buffer_write_address;
  logic signed [  SUM_W-1:0] sum;
  logic signed [  SUM_W-1:0] sum_next;
  logic        [COUNT_W-1:0] valid_count;
  logic        [COUNT_W-1:0] valid_count_next;
  logic                      spectrum_error;
  logic                      spectrum_uncorrectable;

  always_comb begin
    beat_next = beat_data;
    beat_next[{norm_pair[3:0], 4'b0000}+:16] = {norm_sample[1], norm_sample[0]};
    if (norm_first) begin
      sum_next         = '0;
      valid_count_next = '0;
    end else begin
      sum_next         = sum;
      valid_count_next = valid_count;
    end
    for (int lane = 0; lane < 2; lane++) begin
      if (norm_sample_valid[lane]) begin
        sum_next = sum_next + SUM_W'($signed(norm_sample[lane]));
        valid_count_next = valid_count_next + 1'b1;
      end
    end
  end

  assign buffer_write = norm_valid && norm_pair[3:0] == 4'hF;
  assign buffer_write_address = {norm_half, norm_pair[PAIR_W-1:4]};

  always_ff @(posedge clk) begin
    if (norm_valid) begin
      beat_data   <= beat_next;
      sum         <= sum_next;
      valid_count <= valid_count_next;
    end
  end

  always_ff @(posedge clk) begin
    if (reset) begin
      spectrum_error         <= 1'b0;
      spectrum_uncorrectable <= 1'b0;
    end else if (norm_valid) begin
      spectrum_error         <= (!norm_first && spectrum_error) || norm_error;
      spectrum_uncorrectable <= (!norm_first && spectrum_uncorrectable) || norm_uncorrectable;
    end
  end

  // ---------------------------------------------------------------------------
  // Zero-DM mean
  // ---------------------------------------------------------------------------
  logic              zero_valid[1:4];
  logic              zero_half [1:4];
  logic              zero_error[1:4];
  logic              zero_ecc  [1:4];
  logic              zero_empty[1:4];
  logic signed [7:0] zero_mean;

  always_ff @(posedge clk) begin
    if (reset) begin
      for (int k = 1; k <= 4; k++) begin
        zero_valid[k] <= 1'b0;
      end
    end else begin
      zero_valid[1] <= norm_valid && norm_last;
      for (int k = 2; k <= 4; k++) begin
        zero_valid[k] <= zero_valid[k-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    zero_half[1]  <= norm_half;
    zero_error[1] <= (!norm_first && spectrum_error) || norm_error;
    zero_ecc[1]   <= (!norm_first && spectrum_uncorrectable) || norm_uncorrectable;
    zero_empty[1] <= valid_count_next == '0;
    for (int k = 2; k <= 4; k++) begin
      zero_half[k]  <= zero_half[k-1];
      zero_error[k] <= zero_error[k-1];
      zero_ecc[k]   <= zero_ecc[k-1];
      zero_empty[k] <= zero_empty[k-1];
    end
  end

  if (ENABLE_ZERO_DM) begin : g_zero_dm
    logic signed [  SUM_W-1:0] zero_sum;
    logic        [COUNT_W-1:0] zero_count;
    logic        [       24:0] reciprocal;
    logic signed [       31:0] product_low;
    logic signed [       31:0] product_high;
    logic signed [       44:0] total;

    pmt_nrm_recip_table u_table (
        .count     (zero_count),
        .reciprocal(reciprocal)
    );

    // Split multiply: 18 x 13 and 18 x 12 bits, summed in the next stage
    always_ff @(posedge clk) begin
      zero_sum     <= sum_next;
      zero_count   <= valid_count_next;
      product_low  <= 32'(zero_sum) * 32'($signed({1'b0, reciprocal[12:0]}));
      product_high <= 32'(zero_sum) * 32'($signed({1'b0, reciprocal[24:13]}));
      total        <= (45'(product_high) <<< 13) + 45'(product_low) + 45'sd8388608;
      if (zero_empty[3]) begin
        zero_mean <= '0;
      end else begin
        zero_mean <= 8'(total >>> 24);
      end
    end
  end else begin : g_no_zero_dm
    assign zero_mean = '0;
  end

  // ---------------------------------------------------------------------------
  // Half bookkeeping
  // ---------------------------------------------------------------------------
  beam_t             meta_beam        [2];
  seq_t              meta_seq         [2];
  logic              meta_epoch       [2];
  logic              meta_bank        [2];
  logic              meta_has_buffer  [2];
  logic              meta_missing     [2];
  logic              meta_error       [2];
  logic              meta_ecc         [2];
  logic              meta_empty       [2];
  logic signed [7:0] meta_zero_mean   [2];
  logic              half_full        [2];
  logic              emit_half;
  logic              emit_active;
  logic              emit_start;
  logic              emit_done;
  logic              emit_buffer_ecc;
  logic              summary_room;
  logic              read_error_event;
  logic              half_busy_next   [2];

  assign emit_start = !emit_active && half_full[emit_half] && summary_room;
  assign read_error_event = zero_valid[4] && zero_error[4];

  always_comb begin
    half_busy_next = half_busy;
    if (accept) begin
      half_busy_next[next_fill_half] = 1'b1;
    end
    if (emit_done) begin
      half_busy_next[emit_half] = 1'b0;
    end
  end

  // Ready leaves from a flop set from the next state, which keeps its timing.
  // next_fill_half needs no next value, because it moves only on a token,
  // and a token leaves IDLE.
  always_ff @(posedge clk) begin
    if (reset) begin
      slot.ready <= 1'b0;
    end else begin
      slot.ready <= (state_next == STATE_IDLE) && !half_busy_next[next_fill_half];
    end
  end

  always_ff @(posedge clk) begin
    if (reset) begin
      for (int h = 0; h < 2; h++) begin
        half_busy[h] <= 1'b0;
        half_full[h] <= 1'b0;
      end
      emit_half   <= 1'b0;
      emit_active <= 1'b0;
    end else begin
      half_busy <= half_busy_next;
      if (zero_valid[4]) begin
        half_full[zero_half[4]] <= 1'b1;
      end
      if (emit_start) begin
        emit_active <= 1'b1;
      end
      if (emit_done) begin
        emit_active          <= 1'b0;
        half_full[emit_half] <= 1'b0;
        emit_half            <= !emit_half;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (accept) begin
      meta_beam[next_fill_half]       <= slot.token.beam;
      meta_seq[next_fill_half]        <= slot.token.seq;
      meta_epoch[next_fill_half]      <= slot.token.epoch_start;
      meta_bank[next_fill_half]       <= slot.token.bank;
      meta_has_buffer[next_fill_half] <= slot.token.has_buffer;
      meta_missing[next_fill_half]    <= slot.token.has_buffer && !(&slot.token.present);
    end
    if (zero_valid[4]) begin
      meta_error[zero_half[4]]     <= zero_error[4];
      meta_ecc[zero_half[4]]       <= zero_ecc[4];
      meta_empty[zero_half[4]]     <= zero_empty[4];
      meta_zero_mean[zero_half[4]] <= zero_mean;
    end
  end

  // ---------------------------------------------------------------------------
  // Spectrum buffer
  // ---------------------------------------------------------------------------
  logic            buffer_read;
  logic [BEAT_W:0] buffer_read_address;
  logic [   255:0] buffer_read_data;
  logic            buffer_read_uncorrectable;
  logic            buffer_read_corrected;
  logic            buffer_scrub_corrected;
  logic            buffer_scrub_uncorrectable;
  logic            buffer_clear;

  // Zeros into the buffer during the first words of the statistics sweep
  assign buffer_clear = state == STATE_INIT && 32'(sweep_address) < 2 * BEATS;

  pmt_ecc_ram #(
      .DATA_W(256),
      .DEPTH (2 * BEATS)
  ) u_buffer (
      .clk                (clk),
      .reset              (reset),
      .write_enable       (buffer_write || buffer_clear),
      .write_address      (buffer_clear ? (BEAT_W + 1)'(sweep_address) : buffer_write_address),
      .write_data         (buffer_clear ? '0 : beat_next),
      .read_enable        (buffer_read),
      .read_address       (buffer_read_address),
      .read_data          (buffer_read_data),
      .read_corrected     (buffer_read_corrected),
      .read_uncorrectable (buffer_read_uncorrectable),
      .scrub_tick         (scrub.tick),
      .scrub_corrected    (buffer_scrub_corrected),
      .scrub_uncorrectable(buffer_scrub_uncorrectable)
  );

  // ---------------------------------------------------------------------------
  // Second pass
  // ---------------------------------------------------------------------------
  logic  buffer_ecc_event;
  beam_t buffer_ecc_beam;
  seq_t  buffer_ecc_seq;

  pmt_nrm_emit #(
      .ENABLE_ZERO_DM(ENABLE_ZERO_DM)
  ) u_emit (
      .clk                      (clk),
      .reset                    (reset),
      .start                    (emit_start),
      .half                     (emit_half),
      .beam                     (meta_beam[emit_half]),
      .seq                      (meta_seq[emit_half]),
      .epoch_start              (meta_epoch[emit_half]),
      .bank                     (meta_bank[emit_half]),
      .read_error               (meta_error[emit_half]),
      .zero_mean                (meta_zero_mean[emit_half]),
      .zero_dm_enable           (cfg_search[meta_bank[emit_half]].normalize.zero_dm_enable),
      .clip_level               (cfg_search[meta_bank[emit_half]].normalize.clip_level),
      .buffer_read              (buffer_read),
      .buffer_read_address      (buffer_read_address),
      .buffer_read_data         (buffer_read_data),
      .buffer_read_uncorrectable(buffer_read_uncorrectable),
      .spectrum                 (spectrum),
      .done                     (emit_done),
      .buffer_ecc               (emit_buffer_ecc),
      .ecc_event                (buffer_ecc_event),
      .ecc_beam                 (buffer_ecc_beam),
      .ecc_seq                  (buffer_ecc_seq)
  );

  // ---------------------------------------------------------------------------
  // Counters and error log
  // ---------------------------------------------------------------------------
  logic [int'(NRM_LOG_LOST)-1:0] summary_flags;

  always_comb begin
    summary_flags                            = '0;
    summary_flags[3'(NRM_SPECTRA)]           = 1'b1;
    summary_flags[3'(NRM_NO_BUFFER)]         = !meta_has_buffer[emit_half];
    summary_flags[3'(NRM_MISSING_BLOCKS)]    = meta_missing[emit_half];
    summary_flags[3'(NRM_NO_VALID_CHANNELS)] = meta_empty[emit_half];
    summary_flags[3'(NRM_READ_ERROR)]        = meta_error[emit_half];
    summary_flags[3'(NRM_STATISTICS_ECC)]    = meta_ecc[emit_half];
    summary_flags[3'(NRM_BUFFER_ECC)]        = emit_buffer_ecc;
    summary_flags[3'(NRM_EPOCH_CLEAR)]       = meta_epoch[emit_half];
  end

  pmt_nrm_report u_report (
      .clk             (clk),
      .reset           (reset),
      .summary_valid   (emit_done),
      .summary_beam    (meta_beam[emit_half]),
      .summary_flags   (summary_flags),
      .summary_room    (summary_room),
      .stats_ecc_event (stats_ecc_event),
      .stats_ecc_beam  (stats_ecc_beam),
      .stats_ecc_info  ({stats_ecc_seq, stats_ecc_channel}),
      .read_error_event(read_error_event),
      .read_error_beam (meta_beam[zero_half[4]]),
      .read_error_info (meta_seq[zero_half[4]]),
      .buffer_ecc_event(buffer_ecc_event),
      .buffer_ecc_beam (buffer_ecc_beam),
      .buffer_ecc_info (buffer_ecc_seq),
      .count           (count),
      .log             (log)
  );

  // ---------------------------------------------------------------------------
  // ECC reports
  // ---------------------------------------------------------------------------
  logic [4:0] ecc_fixes;
  logic [4:0] ecc_losses;

  assign ecc_fixes = {
    response_corrected,
    stats_scrub_corrected,
    stats_read_corrected,
    buffer_scrub_corrected,
    buffer_read_corrected
  };
  assign ecc_losses = {
    response_uncorrectable,
    stats_scrub_uncorrectable,
    stats_ecc_event,
    buffer_scrub_uncorrectable,
    buffer_read_uncorrectable
  };

  pmt_scrub_report #(
      .SOURCES(5)
  ) u_scrub_report (
      .clk             (clk),
      .reset           (reset),
      .corrected_in    (ecc_fixes),
      .uncorrectable_in(ecc_losses),
      .corrected       (scrub.corrected),
      .uncorrectable   (scrub.uncorrectable)
  );

endmodule
