// =============================================================================
// pmt_nrm_emit.sv : second pass, zero-DM subtraction and spectrum beats
// =============================================================================

module pmt_nrm_emit
  import pmt_pkg::*;
#(
    parameter bit ENABLE_ZERO_DM = 1'b1,
    localparam int BEATS = NUM_CHANNELS / 32,
    localparam int BEAT_W = $clog2(BEATS)
) (
    input logic              clk,
    input logic              reset,
    input logic              start,
    input logic              half,
    input beam_t             beam,
    input seq_t              seq,
    input logic              epoch_start,
    input logic              bank,
    input logic              read_error,
    input logic signed [7:0] zero_mean,
    input logic              zero_dm_enable,
    input logic        [6:0] clip_level,

    output logic            buffer_read,
    output logic [BEAT_W:0] buffer_read_address,
    input  logic [   255:0] buffer_read_data,
    input  logic            buffer_read_uncorrectable,

    pmt_spectrum_if.source spectrum,

    output logic  done,
    output logic  buffer_ecc,
    output logic  ecc_event,
    output beam_t ecc_beam,
    output seq_t  ecc_seq
);

  localparam int LANES = 32;
  localparam int OUT_DEPTH = 4;
  localparam int OUT_COUNT_W = $clog2(OUT_DEPTH + 1);
  localparam logic [OUT_COUNT_W:0] OUT_LIMIT = (OUT_COUNT_W + 1)'(unsigned'(OUT_DEPTH));
  localparam logic [BEAT_W:0] LAST_BEAT = (BEAT_W + 1)'(unsigned'(BEATS - 1));
  localparam logic signed [7:0] FLAG_CODE = -8'sd128;

  typedef struct packed {
    beam_t        beam;
    seq_t         seq;
    logic         epoch_start;
    logic         bank;
    logic         last;
    logic         invalid;
    logic [255:0] data;
  } beat_t;

  // ---------------------------------------------------------------------------
  // Buffer reads, paced by room in the output FIFO
  // ---------------------------------------------------------------------------
  logic                   active;
  logic [       BEAT_W:0] issue_beat;
  logic [OUT_COUNT_W-1:0] out_count;
  logic                   read_valid;
  logic                   read_last;
  logic                   beat_valid;
  logic                   beat_last;
  logic                   beat_uncorrectable;
  logic [          255:0] beat_data;
  logic                   uncorrectable_seen;

  assign buffer_read = active && !issue_beat[BEAT_W] &&
                       ((OUT_COUNT_W + 1)'(out_count) + (OUT_COUNT_W + 1)'(read_valid) +
                        (OUT_COUNT_W + 1)'(beat_valid) < OUT_LIMIT);
  assign buffer_read_address = {half, issue_beat[BEAT_W-1:0]};

  always_ff @(posedge clk) begin
    if (reset) begin
      active     <= 1'b0;
      issue_beat <= '0;
      read_valid <= 1'b0;
      beat_valid <= 1'b0;
    end else begin
      if (start) begin
        active     <= 1'b1;
        issue_beat <= '0;
      end else if (buffer_read) begin
        issue_beat <= issue_beat + 1'b1;
        active     <= issue_beat != LAST_BEAT;
      end
      read_valid <= buffer_read;
      beat_valid <= read_valid;
    end
  end

  always_ff @(posedge clk) begin
    read_last          <= issue_beat == LAST_BEAT;
    beat_last          <= read_last;
    beat_data          <= buffer_read_data;
    beat_uncorrectable <= buffer_read_uncorrectable;
  end

  // ---------------------------------------------------------------------------
  // Zero-DM subtraction and clip
  // ---------------------------------------------------------------------------
  logic                subtract;
  logic signed [  8:0] clip_high;
  logic signed [  8:0] clip_low;
  logic        [255:0] out_data;

  assign subtract  = ENABLE_ZERO_DM && zero_dm_enable;
  assign clip_high = $signed({2'b00, clip_level});
  assign clip_low  = -clip_high;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      logic signed [7:0] sample;
      logic signed [8:0] difference;
      sample     = $signed(beat_data[8*lane+:8]);
      difference = 9'(sample) - 9'(zero_mean);
      if (sample == FLAG_CODE || !subtract) begin
        out_data[8*lane+:8] = $unsigned(sample);
      end else if (difference > clip_high) begin
        out_data[8*lane+:8] = clip_high[7:0];
      end else if (difference < clip_low) begin
        out_data[8*lane+:8] = clip_low[7:0];
      end else begin
        out_data[8*lane+:8] = difference[7:0];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Output FIFO
  // ---------------------------------------------------------------------------
  beat_t out_beat;
  beat_t head;

  assign out_beat = '{
          beam: beam,
          seq: seq,
          epoch_start: epoch_start,
          bank: bank,
          last: beat_last,
          invalid: read_error || uncorrectable_seen || beat_uncorrectable,
          data: out_data
      };

  pmt_sync_fifo #(
      .WIDTH($bits(beat_t)),
      .DEPTH(OUT_DEPTH)
  ) u_out_fifo (
      .clk      (clk),
      .reset    (reset),
      .in_valid (beat_valid),
      // Reads start only with room for their beat counted in out_count, so
      // the push always finds room (checked by emit_never_dropped)
      /* verilator lint_off PINCONNECTEMPTY */
      .in_ready (),
      /* verilator lint_on PINCONNECTEMPTY */
      .in_data  (out_beat),
      .out_valid(spectrum.valid),
      .out_ready(spectrum.ready),
      .out_data (head),
      .count    (out_count)
  );

  assign spectrum.beam        = head.beam;
  assign spectrum.seq         = head.seq;
  assign spectrum.epoch_start = head.epoch_start;
  assign spectrum.bank        = head.bank;
  assign spectrum.last        = head.last;
  assign spectrum.invalid     = head.invalid;
  assign spectrum.data        = head.data;

  // ---------------------------------------------------------------------------
  // Spectrum completion
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (reset) begin
      uncorrectable_seen <= 1'b0;
    end else if (start) begin
      uncorrectable_seen <= 1'b0;
    end else if (beat_valid && beat_uncorrectable) begin
      uncorrectable_seen <= 1'b1;
    end
  end

  assign done       = beat_valid && beat_last;
  assign buffer_ecc = uncorrectable_seen || beat_uncorrectable;
  assign ecc_event  = beat_valid && beat_uncorrectable && !uncorrectable_seen;
  assign ecc_beam   = beam;
  assign ecc_seq    = seq;

endmodule
