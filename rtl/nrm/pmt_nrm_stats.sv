// =============================================================================
// pmt_nrm_stats.sv : running statistics and normalization, two channels
// =============================================================================

module pmt_nrm_stats
  import pmt_pkg::*;
#(
    localparam int PAIRS = NUM_CHANNELS / 2,
    localparam int PAIR_W = $clog2(PAIRS),
    localparam int STATS_DEPTH = NUM_BEAMS * PAIRS,
    localparam int STATS_ADDR_W = $clog2(STATS_DEPTH)
) (
    input logic        clk,
    input logic        reset,
    input cfg_search_t cfg_search[2],

    // Channel pairs in
    input logic                    in_valid,
    input beam_t                   in_beam,
    input logic  [PAIR_W-1:0]      in_pair,
    input logic                    in_bank,
    input logic  [      15:0]      in_seq,
    input logic  [       1:0][7:0] in_sample,
    input logic  [       1:0]      in_sample_valid,
    input logic                    in_first,
    input logic                    in_last,
    input logic                    in_half,
    input logic                    in_error,

    // Initialization and clear writes
    input logic                    sweep_write,
    input logic [STATS_ADDR_W-1:0] sweep_address,

    // Normalized pairs out
    output logic                   out_valid,
    output logic [PAIR_W-1:0]      out_pair,
    output logic [       1:0][7:0] out_sample,
    output logic [       1:0]      out_sample_valid,
    output logic                   out_first,
    output logic                   out_last,
    output logic                   out_half,
    output logic                   out_error,
    output logic                   out_uncorrectable,

    // Double-bit error in a statistics word
    output logic         ecc_event,
    output beam_t        ecc_beam,
    output logic  [15:0] ecc_seq,
    output logic  [15:0] ecc_channel,

    output logic busy,

    input  logic scrub_tick,
    output logic scrub_corrected,
    output logic scrub_uncorrectable,
    output logic read_corrected
);

  localparam int LANES = 2;
  localparam int MEAN_W = 24;
  localparam int VARIANCE_W = 32;
  localparam int ENTRY_W = 1 + MEAN_W + VARIANCE_W;
  localparam int WORD_W = LANES * ENTRY_W;
  localparam int DEPTH = 9;
  localparam logic [VARIANCE_W-1:0] VARIANCE_FLOOR = 32'd256;
  localparam logic signed [7:0] FLAG_CODE = -8'sd128;

  typedef struct packed {
    logic                  seeded;
    logic [MEAN_W-1:0]     mean;
    logic [VARIANCE_W-1:0] variance;
  } entry_t;

  typedef struct packed {
    beam_t                   beam;
    logic [PAIR_W-1:0]       pair;
    logic                    bank;
    logic [15:0]             seq;
    logic [1:0][7:0] sample;
    logic [1:0]              sample_valid;
    logic                    first;
    logic                    last;
    logic                    half;
    logic                    error;
  } carry_t;

  // ---------------------------------------------------------------------------
  // Pipeline carry
  // ---------------------------------------------------------------------------
  // Stage k holds the pair that entered k cycles ago. The RAM answers in
  // stage 1, the word is written back from stage 6 and leaves at stage 9.
  logic   stage_valid[1:DEPTH];
  carry_t stage      [1:DEPTH];
  carry_t in_carry;

  assign in_carry = '{
          beam: in_beam,
          pair: in_pair,
          bank: in_bank,
          seq: in_seq,
          sample : in_sample,
          sample_valid: in_sample_valid,
          first: in_first,
          last: in_last,
          half: in_half,
          error: in_error
      };

  always_ff @(posedge clk) begin
    if (reset) begin
      for (int k = 1; k <= DEPTH; k++) begin
        stage_valid[k] <= 1'b0;
      end
    end else begin
      stage_valid[1] <= in_valid;
      for (int k = 2; k <= DEPTH; k++) begin
        stage_valid[k] <= stage_valid[k-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    stage[1] <= in_carry;
    for (int k = 2; k <= DEPTH; k++) begin
      stage[k] <= stage[k-1];
    end
  end

  always_comb begin
    busy = 1'b0;
    for (int k = 1; k <= DEPTH; k++) begin
      busy = busy || stage_valid[k];
    end
  end

  // ---------------------------------------------------------------------------
  // Statistics RAM
  // ---------------------------------------------------------------------------
  // Flagged pairs neither read nor write the RAM.
  logic                    read_enable;
  logic [STATS_ADDR_W-1:0] read_address;
  logic [      WORD_W-1:0] read_data;
  logic                    read_uncorrectable;
  logic                    write_enable;
  logic [STATS_ADDR_W-1:0] write_address;
  logic [      WORD_W-1:0] write_data;
  logic                    stage_read         [1:6];
  logic [STATS_ADDR_W-1:0] stage_address      [1:6];

  assign read_enable  = in_valid && (in_sample_valid != '0);
  assign read_address = {in_beam, in_pair};

  always_ff @(posedge clk) begin
    if (reset) begin
      for (int k = 1; k <= 6; k++) begin
        stage_read[k] <= 1'b0;
      end
    end else begin
      stage_read[1] <= read_enable;
      for (int k = 2; k <= 6; k++) begin
        stage_read[k] <= stage_read[k-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    stage_address[1] <= read_address;
    for (int k = 2; k <= 6; k++) begin
      stage_address[k] <= stage_address[k-1];
    end
  end

  pmt_ecc_ram #(
      .DATA_W(WORD_W),
      .DEPTH (STATS_DEPTH)
  ) u_ram (
      .clk                (clk),
      .reset              (reset),
      .write_enable       (write_enable),
      .write_address      (write_address),
      .write_data         (write_data),
      .read_enable        (read_enable),
      .read_address       (read_address),
      .read_data          (read_data),
      .read_corrected     (read_corrected),
      .read_uncorrectable (read_uncorrectable),
      .scrub_tick         (scrub_tick),
      .scrub_corrected    (scrub_corrected),
      .scrub_uncorrectable(scrub_uncorrectable)
  );

  // ---------------------------------------------------------------------------
  // Stage 2: entry as read
  // ---------------------------------------------------------------------------
  entry_t s2_entry         [LANES];
  logic   s2_uncorrectable;

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      s2_entry[lane] <= read_data[lane*ENTRY_W+:ENTRY_W];
    end
    s2_uncorrectable <= stage_read[1] && read_uncorrectable;
  end

  assign ecc_event   = stage_valid[2] && s2_uncorrectable;
  assign ecc_beam    = stage[2].beam;
  assign ecc_seq     = stage[2].seq;
  assign ecc_channel = 16'({stage[2].pair, 1'b0});

  // ---------------------------------------------------------------------------
  // Stage 3: deviation and inverse square root launch
  // ---------------------------------------------------------------------------
  logic signed [     24:0] deviation        [LANES];
  logic        [     31:0] floored          [LANES];
  logic        [     15:0] inverse_mantissa [LANES];
  logic        [      4:0] inverse_shift    [LANES];

  logic signed [     24:0] s3_deviation     [LANES];
  entry_t                  s3_entry         [LANES];
  logic        [LANES-1:0] s3_seed;
  logic                    s3_uncorrectable;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_inverse
    assign deviation[lane] = $signed(
        {1'b0, stage[2].sample[lane], 16'h0000}
    ) - $signed(
        {1'b0, s2_entry[lane].mean}
    );
    assign floored[lane] = (s2_entry[lane].variance < VARIANCE_FLOOR) ? VARIANCE_FLOOR :
                                                                        s2_entry[lane].variance;

    pmt_inv_sqrt u_inv_sqrt (
        .clk         (clk),
        .reset       (reset),
        .in_valid    (stage_valid[2]),
        .in_value    (floored[lane]),
        // The pipeline keeps its own valid stages
        /* verilator lint_off PINCONNECTEMPTY */
        .out_valid   (),
        /* verilator lint_on PINCONNECTEMPTY */
        .out_mantissa(inverse_mantissa[lane]),
        .out_shift   (inverse_shift[lane])
    );
  end

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      s3_deviation[lane] <= deviation[lane];
      s3_entry[lane] <= s2_entry[lane];
      s3_seed[lane] <= stage[2].sample_valid[lane] && (!s2_entry[lane].seeded || s2_uncorrectable);
    end
    s3_uncorrectable <= s2_uncorrectable;
  end

  // ---------------------------------------------------------------------------
  // Stage 4: square and mean update
  // ---------------------------------------------------------------------------
  logic signed [     16:0] s3_scaled        [LANES];
  logic signed [     24:0] mean_step        [LANES];

  logic        [     32:0] s4_square        [LANES];
  logic        [     23:0] s4_mean          [LANES];
  logic signed [     16:0] s4_scaled        [LANES];
  entry_t                  s4_entry         [LANES];
  logic        [LANES-1:0] s4_seed;
  logic                    s4_uncorrectable;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      s3_scaled[lane] = 17'(s3_deviation[lane] >>> 8);
      mean_step[lane] = s3_deviation[lane] >>> cfg_search[stage[3].bank].normalize.mean_shift;
    end
  end

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      s4_square[lane] <= $unsigned(33'(s3_scaled[lane] * s3_scaled[lane]));
      s4_mean[lane]   <= $unsigned(24'($signed({1'b0, s3_entry[lane].mean}) + mean_step[lane]));
      s4_scaled[lane] <= s3_scaled[lane];
      s4_entry[lane]  <= s3_entry[lane];
    end
    s4_seed          <= s3_seed;
    s4_uncorrectable <= s3_uncorrectable;
  end

  // ---------------------------------------------------------------------------
  // Stage 5: variance difference
  // ---------------------------------------------------------------------------
  logic signed [     33:0] s5_difference    [LANES];
  logic        [     23:0] s5_mean          [LANES];
  logic signed [     16:0] s5_scaled        [LANES];
  entry_t                  s5_entry         [LANES];
  logic        [LANES-1:0] s5_seed;
  logic                    s5_uncorrectable;

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      s5_difference[lane] <= $signed(
          {1'b0, s4_square[lane]}
      ) - $signed(
          {2'b00, s4_entry[lane].variance}
      );
      s5_mean[lane] <= s4_mean[lane];
      s5_scaled[lane] <= s4_scaled[lane];
      s5_entry[lane] <= s4_entry[lane];
    end
    s5_seed          <= s4_seed;
    s5_uncorrectable <= s4_uncorrectable;
  end

  // ---------------------------------------------------------------------------
  // Stage 6: variance update and write-back
  // ---------------------------------------------------------------------------
  logic signed [34:0] variance_next[LANES];
  entry_t             updated      [LANES];

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      variance_next[lane] = $signed({3'b000, s5_entry[lane].variance}) +
          35'(s5_difference[lane] >>> cfg_search[stage[5].bank].normalize.variance_shift);
      if (s5_seed[lane]) begin
        updated[lane] = '{
            seeded: 1'b1,
            mean: {stage[5].sample[lane], 16'h0000},
            variance: cfg_search[stage[5].bank].normalize.initial_variance
        };
      end else if (stage[5].sample_valid[lane]) begin
        updated[lane] = '{
            seeded: 1'b1,
            mean: s5_mean[lane],
            variance: variance_next[lane][31:0]
        };
      end else if (s5_uncorrectable) begin
        updated[lane] = '0;
      end else begin
        updated[lane] = s5_entry[lane];
      end
    end
  end

  logic              s6_write;
  logic [WORD_W-1:0] s6_word;

  always_ff @(posedge clk) begin
    if (reset) begin
      s6_write <= 1'b0;
    end else begin
      s6_write <= stage_valid[5] && stage_read[5];
    end
  end

  always_ff @(posedge clk) begin
    s6_word <= {updated[1], updated[0]};
  end

  // Sweeps run only while the pipeline is empty
  assign write_enable  = s6_write || sweep_write;
  assign write_address = s6_write ? stage_address[6] : sweep_address;
  assign write_data    = s6_write ? s6_word : '0;

  // ---------------------------------------------------------------------------
  // Stage 6 to 9: scaling, rounding and clipping
  // ---------------------------------------------------------------------------
  logic signed [     16:0] s6_scaled[LANES];
  logic        [LANES-1:0] s6_seed;

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      s6_scaled[lane] <= s5_scaled[lane];
    end
    s6_seed <= s5_seed;
  end

  logic signed [     33:0] s7_product[LANES];
  logic        [      4:0] s7_shift  [LANES];
  logic        [LANES-1:0] s7_seed;

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      s7_product[lane] <= s6_scaled[lane] * $signed({1'b0, inverse_mantissa[lane]});
      s7_shift[lane]   <= inverse_shift[lane];
    end
    s7_seed <= s6_seed;
  end

  // Round half up as ((P >>> (10+s)) + 1) >>> 1, which equals
  // (P + 2^(10+s)) >>> (11+s) and keeps the wide shift apart from the add.
  logic signed [     24:0] s8_halves[LANES];
  logic        [LANES-1:0] s8_seed;

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      s8_halves[lane] <= 25'(s7_product[lane] >>> (6'd10 + 6'(s7_shift[lane])));
    end
    s8_seed <= s7_seed;
  end

  logic signed [25:0] s8_value[LANES];

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      s8_value[lane] = (26'(s8_halves[lane]) + 26'sd1) >>> 1;
    end
  end

  logic signed [25:0] clip_high;
  logic signed [25:0] clip_low;
  logic        [ 7:0] clipped   [LANES];

  assign clip_high = $signed(26'(cfg_search[stage[8].bank].normalize.clip_level));
  assign clip_low  = -clip_high;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      if (!stage[8].sample_valid[lane]) begin
        clipped[lane] = FLAG_CODE;
      end else if (s8_seed[lane]) begin
        clipped[lane] = '0;
      end else if (s8_value[lane] > clip_high) begin
        clipped[lane] = clip_high[7:0];
      end else if (s8_value[lane] < clip_low) begin
        clipped[lane] = clip_low[7:0];
      end else begin
        clipped[lane] = s8_value[lane][7:0];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Output
  // ---------------------------------------------------------------------------
  logic s9_uncorrectable_pending[6:8];

  always_ff @(posedge clk) begin
    s9_uncorrectable_pending[6] <= s5_uncorrectable;
    s9_uncorrectable_pending[7] <= s9_uncorrectable_pending[6];
    s9_uncorrectable_pending[8] <= s9_uncorrectable_pending[7];
  end

  always_ff @(posedge clk) begin
    out_sample[0]     <= clipped[0];
    out_sample[1]     <= clipped[1];
    out_uncorrectable <= s9_uncorrectable_pending[8];
  end

  assign out_valid        = stage_valid[DEPTH];
  assign out_pair         = stage[DEPTH].pair;
  assign out_sample_valid = stage[DEPTH].sample_valid;
  assign out_first        = stage[DEPTH].first;
  assign out_last         = stage[DEPTH].last;
  assign out_half         = stage[DEPTH].half;
  assign out_error        = stage[DEPTH].error;

endmodule
