// =============================================================================
// pmt_inv_sqrt.sv : pipelined inverse square root, table and Newton step
// =============================================================================

module pmt_inv_sqrt (
    input  logic        clk,
    input  logic        reset,
    input  logic        in_valid,
    input  logic [31:0] in_value,
    output logic        out_valid,
    output logic [15:0] out_mantissa,
    output logic [ 4:0] out_shift
);

  localparam logic [17:0] THREE_HALF_SCALE = 18'd98304;

  // ---------------------------------------------------------------------------
  // Stage 1: normalize to [1, 4) by an even shift
  // ---------------------------------------------------------------------------
  logic [ 3:0] half_exponent;
  logic [15:0] normalized;

  always_comb begin
    half_exponent = '0;
    for (int i = 0; i < 32; i++) begin
      if (in_value[i]) begin
        half_exponent = 4'(i >> 1);
      end
    end
  end

  logic        s1_valid;
  logic        s1_zero;
  logic [15:0] s1_normalized;
  logic [ 3:0] s1_exponent;

  assign normalized = 16'((in_value << (5'd30 - {half_exponent, 1'b0})) >> 16);

  always_ff @(posedge clk) begin
    if (reset) begin
      s1_valid <= 1'b0;
    end else begin
      s1_valid <= in_valid;
    end
  end

  always_ff @(posedge clk) begin
    s1_zero       <= in_value == '0;
    s1_normalized <= normalized;
    s1_exponent   <= half_exponent;
  end

  // ---------------------------------------------------------------------------
  // Stage 2: seed and its square from the table
  // ---------------------------------------------------------------------------
  // x y0^2 is split as (i 2^10 + low) y0^2, where i is the table index, so
  // the table supplies i y0^2 and only the low ten bits are multiplied.
  logic [15:0] seed;
  logic [16:0] seed_square;
  logic [22:0] index_square;

  pmt_inv_sqrt_table u_table (
      .index       (s1_normalized[15:10]),
      .seed        (seed),
      .seed_square (seed_square),
      .index_square(index_square)
  );

  logic        s2_valid;
  logic        s2_zero;
  logic [15:0] s2_seed;
  logic [ 9:0] s2_mantissa_low;
  logic [16:0] s2_seed_square;
  logic [22:0] s2_index_square;
  logic [ 3:0] s2_exponent;

  always_ff @(posedge clk) begin
    if (reset) begin
      s2_valid <= 1'b0;
    end else begin
      s2_valid <= s1_valid;
    end
  end

  always_ff @(posedge clk) begin
    s2_zero         <= s1_zero;
    s2_seed         <= seed;
    s2_mantissa_low <= s1_normalized[9:0];
    s2_seed_square  <= seed_square;
    s2_index_square <= index_square;
    s2_exponent     <= s1_exponent;
  end

  // ---------------------------------------------------------------------------
  // Stage 3: x * y0^2 in units of 2^-15
  // ---------------------------------------------------------------------------
  logic [32:0] product;
  logic [18:0] residual;
  logic        s3_valid;
  logic        s3_zero;
  logic [15:0] s3_seed;
  logic [18:0] s3_residual;
  logic [ 3:0] s3_exponent;

  assign product  = {s2_index_square, 10'd0} + 33'(s2_mantissa_low * s2_seed_square);

  assign residual = 19'(product >> 14);

  always_ff @(posedge clk) begin
    if (reset) begin
      s3_valid <= 1'b0;
    end else begin
      s3_valid <= s2_valid;
    end
  end

  always_ff @(posedge clk) begin
    s3_zero     <= s2_zero;
    s3_seed     <= s2_seed;
    s3_residual <= residual;
    s3_exponent <= s2_exponent;
  end

  // ---------------------------------------------------------------------------
  // Stage 4: y1 = y0 * (3 - x y0^2) / 2
  // ---------------------------------------------------------------------------
  logic [17:0] correction;
  logic [33:0] refined;
  logic [17:0] refined_high;

  assign correction = ({1'b0, s3_residual} >= {2'b0, THREE_HALF_SCALE}) ? '0 :
                      THREE_HALF_SCALE - s3_residual[17:0];
  assign refined = s3_seed * correction;
  assign refined_high = 18'(refined >> 16);

  always_ff @(posedge clk) begin
    if (reset) begin
      out_valid <= 1'b0;
    end else begin
      out_valid <= s3_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (s3_zero) begin
      out_mantissa <= '0;
      out_shift    <= '0;
    end else begin
      out_mantissa <= (refined_high > 18'hFFFF) ? 16'hFFFF : refined_high[15:0];
      out_shift    <= {1'b0, s3_exponent};
    end
  end

endmodule
