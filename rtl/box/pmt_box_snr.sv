// =============================================================================
// pmt_box_snr.sv : S/N of one boxcar width
// =============================================================================

module pmt_box_snr
  import pmt_pkg::*;
#(
    parameter int WIDTH_INDEX = 0,

    // Lane widths from the box bounds N <= w NC and |S| <= w 2^14
    localparam int CHANNEL_BITS = $clog2(NUM_CHANNELS),
    localparam int COUNT_W      = WIDTH_INDEX + CHANNEL_BITS + 1,
    localparam int SUM_W        = 15 + WIDTH_INDEX
) (
    input  logic                           clk,
    input  logic                           reset,
    input  logic                           in_valid,
    input  logic signed   [     SUM_W-1:0] box_sum,
    input  logic          [   COUNT_W-1:0] box_count,
    input  box_bad_t                       box_bad,
    input  box_mean_t                      mean,
    input  box_variance_t                  variance,
    input  logic          [FRACTION_W-1:0] min_fraction,
    output logic                           out_valid,
    output logic                           out_box_valid,
    output snr_t                           out_snr,
    output logic          [FRACTION_W-1:0] out_fraction
);

  localparam int FRACTION_SHIFT = WIDTH_INDEX + CHANNEL_BITS - FRACTION_W;
  localparam int MEAN_COUNT_W = 16 + COUNT_W;
  localparam int SCALE_W = (16 + COUNT_W - 1 > 32) ? 32 : 16 + COUNT_W - 1;
  localparam int DEVIATION_W = ((SUM_W + 11 > MEAN_COUNT_W) ? SUM_W + 11 : MEAN_COUNT_W) + 1;
  localparam int DQ_W = DEVIATION_W - 9;
  localparam int HIGH_W = DQ_W - 12;
  localparam int HIGH_PRODUCT_W = HIGH_W + 17;
  localparam int PRODUCT_W = DQ_W + 17;
  localparam int ALIGN = 3;

  // ---------------------------------------------------------------------------
  // Stage 1: validity, fraction, mu N and v N
  // ---------------------------------------------------------------------------
  logic        [     COUNT_W-1:0] fraction_full;
  logic        [  FRACTION_W-1:0] fraction;
  logic                           c_valid;
  logic                           c_box_valid;
  logic        [  FRACTION_W-1:0] c_fraction;
  logic signed [       SUM_W-1:0] c_sum;
  logic signed [MEAN_COUNT_W-1:0] c_mean_count;
  logic        [     SCALE_W-1:0] c_scale;

  assign fraction_full = box_count >> FRACTION_SHIFT;
  assign fraction = (fraction_full > COUNT_W'(8'd255)) ? 8'd255 : fraction_full[FRACTION_W-1:0];

  always_ff @(posedge clk) begin
    if (reset) begin
      c_valid <= 1'b0;
    end else begin
      c_valid <= in_valid;
    end
  end

  always_ff @(posedge clk) begin
    c_box_valid  <= box_bad == '0 && box_count != '0 && fraction >= min_fraction;
    c_fraction   <= fraction;
    c_sum        <= box_sum;
    c_mean_count <= MEAN_COUNT_W'(mean) * MEAN_COUNT_W'($signed({1'b0, box_count}));
    c_scale      <= SCALE_W'(variance) * SCALE_W'(box_count);
  end

  // ---------------------------------------------------------------------------
  // Stage 2: D = S 2^11 - mu N, rounded to two fraction bits
  // ---------------------------------------------------------------------------
  logic signed [DEVIATION_W-1:0] deviation;
  logic signed [       DQ_W-1:0] d_quarter  [ALIGN+1];
  logic                          d_box_valid[ALIGN+1];
  logic        [ FRACTION_W-1:0] d_fraction [ALIGN+1];

  // The +256 rounding term fills the zero bits below S, so no extra adder is needed
  assign deviation = DEVIATION_W'($signed({c_sum, 11'h100})) - DEVIATION_W'(c_mean_count);

  always_ff @(posedge clk) begin
    d_quarter[0]   <= DQ_W'(deviation >>> 9);
    d_box_valid[0] <= c_box_valid;
    d_fraction[0]  <= c_fraction;
    for (int k = 1; k <= ALIGN; k++) begin
      d_quarter[k]   <= d_quarter[k-1];
      d_box_valid[k] <= d_box_valid[k-1];
      d_fraction[k]  <= d_fraction[k-1];
    end
  end

  // ---------------------------------------------------------------------------
  // Inverse square root of v N, aligned with the last delay stage
  // ---------------------------------------------------------------------------
  logic        root_valid;
  logic [15:0] root_mantissa;
  logic [ 4:0] root_shift;

  pmt_inv_sqrt u_inv_sqrt (
      .clk         (clk),
      .reset       (reset),
      .in_valid    (c_valid),
      .in_value    (32'(c_scale)),
      .out_valid   (root_valid),
      .out_mantissa(root_mantissa),
      .out_shift   (root_shift)
  );

  // ---------------------------------------------------------------------------
  // Stage 3: Dq times the mantissa in two halves
  // ---------------------------------------------------------------------------
  logic                             e_valid;
  logic signed [HIGH_PRODUCT_W-1:0] e_high;
  logic        [              27:0] e_low;
  logic        [               4:0] e_shift;
  logic                             e_box_valid;
  logic        [    FRACTION_W-1:0] e_fraction;
  logic signed [        HIGH_W-1:0] d_high;
  logic signed [              16:0] mantissa_signed;

  assign d_high = d_quarter[ALIGN][DQ_W-1:12];
  assign mantissa_signed = {1'b0, root_mantissa};

  always_ff @(posedge clk) begin
    if (reset) begin
      e_valid <= 1'b0;
    end else begin
      e_valid <= root_valid;
    end
  end

  always_ff @(posedge clk) begin
    e_high      <= HIGH_PRODUCT_W'(d_high) * HIGH_PRODUCT_W'(mantissa_signed);
    e_low       <= 28'(d_quarter[ALIGN][11:0]) * 28'(root_mantissa);
    e_shift     <= root_shift;
    e_box_valid <= d_box_valid[ALIGN];
    e_fraction  <= d_fraction[ALIGN];
  end

  // ---------------------------------------------------------------------------
  // Stage 4: full product
  // ---------------------------------------------------------------------------
  logic                         f_valid;
  logic signed [ PRODUCT_W-1:0] f_product;
  logic        [           4:0] f_shift;
  logic                         f_box_valid;
  logic        [FRACTION_W-1:0] f_fraction;

  always_ff @(posedge clk) begin
    if (reset) begin
      f_valid <= 1'b0;
    end else begin
      f_valid <= e_valid;
    end
  end

  always_ff @(posedge clk) begin
    f_product   <= (PRODUCT_W'(e_high) <<< 12) + $signed(PRODUCT_W'(e_low));
    f_shift     <= e_shift;
    f_box_valid <= e_box_valid;
    f_fraction  <= e_fraction;
  end

  // ---------------------------------------------------------------------------
  // Stage 5: shift by 5 + e, keeping one bit for rounding
  // ---------------------------------------------------------------------------
  logic                         g_valid;
  logic signed [ PRODUCT_W-1:0] g_scaled;
  logic                         g_box_valid;
  logic        [FRACTION_W-1:0] g_fraction;

  always_ff @(posedge clk) begin
    if (reset) begin
      g_valid <= 1'b0;
    end else begin
      g_valid <= f_valid;
    end
  end

  always_ff @(posedge clk) begin
    g_scaled    <= f_product >>> (6'd5 + 6'(f_shift));
    g_box_valid <= f_box_valid;
    g_fraction  <= f_fraction;
  end

  // ---------------------------------------------------------------------------
  // Stage 6: round half up and saturate
  // ---------------------------------------------------------------------------
  logic signed [PRODUCT_W-1:0] rounded;

  assign rounded = (g_scaled + PRODUCT_W'(1)) >>> 1;

  always_ff @(posedge clk) begin
    if (reset) begin
      out_valid <= 1'b0;
    end else begin
      out_valid <= g_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (rounded > PRODUCT_W'(32767)) begin
      out_snr <= 16'sd32767;
    end else if (rounded < -PRODUCT_W'(32768)) begin
      out_snr <= -16'sd32768;
    end else begin
      out_snr <= snr_t'(rounded);
    end
    out_box_valid <= g_box_valid;
    out_fraction  <= g_fraction;
  end

endmodule
