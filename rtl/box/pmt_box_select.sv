// =============================================================================
// pmt_box_select.sv : best boxcar width per sample
// =============================================================================

module pmt_box_select
  import pmt_pkg::*;
(
    input  logic                          clk,
    input  logic                          reset,
    input  logic                          in_valid,
    input  logic                          box_valid      [NUM_BOX_WIDTHS],
    input  snr_t                          box_snr        [NUM_BOX_WIDTHS],
    input  logic         [FRACTION_W-1:0] box_fraction   [NUM_BOX_WIDTHS],
    output logic                          out_valid,
    output logic                          out_snr_valid,
    output width_index_t                  out_width_index,
    output snr_t                          out_snr,
    output logic         [FRACTION_W-1:0] out_fraction
);

  typedef struct packed {
    logic                  valid;
    width_index_t          index;
    snr_t                  snr;
    logic [FRACTION_W-1:0] fraction;
  } choice_t;

  // The wider box wins only with a strictly greater S/N
  function automatic choice_t better(input choice_t narrow, input choice_t wide);
    if (wide.valid && (!narrow.valid || wide.snr > narrow.snr)) begin
      return wide;
    end
    return narrow;
  endfunction

  choice_t candidate[NUM_BOX_WIDTHS];

  always_comb begin
    for (int i = 0; i < NUM_BOX_WIDTHS; i++) begin
      candidate[i] = '{
          valid: box_valid[i],
          index: width_index_t'(i),
          snr: box_snr[i],
          fraction: box_fraction[i]
      };
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 1: neighbouring widths in pairs
  // ---------------------------------------------------------------------------
  // One comparison per stage-1 path, because the S/N lanes can be laid out in
  // another partition whose outputs arrive late in the cycle
  logic    pair_valid;
  choice_t pair_best[4];

  always_ff @(posedge clk) begin
    if (reset) begin
      pair_valid <= 1'b0;
    end else begin
      pair_valid <= in_valid;
    end
  end

  always_ff @(posedge clk) begin
    pair_best[0] <= better(candidate[0], candidate[1]);
    pair_best[1] <= better(candidate[2], candidate[3]);
    pair_best[2] <= better(candidate[4], candidate[5]);
    pair_best[3] <= candidate[6];
  end

  // ---------------------------------------------------------------------------
  // Stage 2: overall best, zero when no box is valid
  // ---------------------------------------------------------------------------
  choice_t best;

  assign best = better(better(pair_best[0], pair_best[1]), better(pair_best[2], pair_best[3]));

  always_ff @(posedge clk) begin
    if (reset) begin
      out_valid <= 1'b0;
    end else begin
      out_valid <= pair_valid;
    end
  end

  always_ff @(posedge clk) begin
    out_snr_valid   <= best.valid;
    out_width_index <= best.valid ? best.index : '0;
    out_snr         <= best.valid ? best.snr : snr_t'(0);
    out_fraction    <= best.valid ? best.fraction : '0;
  end

endmodule
