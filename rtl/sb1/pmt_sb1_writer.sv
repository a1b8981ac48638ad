// =============================================================================
// pmt_sb1_writer.sv : coarse series beats and done tokens
// =============================================================================

module pmt_sb1_writer (
    input logic clk,
    input logic reset,

    input  logic                            push_valid,
    input  pmt_sb_pkg::writer_entry_t       push_entry,
    output logic                      [4:0] count,

    pmt_series_write_if.client series_write,
    pmt_token_if.source        done,

    // Queue ECC events
    output logic                  queue_corrected,
    output logic                  queue_error_pulse,
    output pmt_pkg::block_token_t queue_error_token
);
  import pmt_pkg::*;
  import pmt_sb_pkg::*;

  localparam int DEPTH = 16;
  localparam int SERIES_W = BEAM_W + BLOCK_W + SUBBAND_W + COARSE_TRIAL_W + 1 + DRAM_DATA_W;

  // The entry is padded to whole granules, because its width depends on the size
  localparam int GRANULES = 5;
  localparam int ENTRY_W = $bits(writer_entry_t);
  localparam int QUEUE_W = GRANULES * ((ENTRY_W + GRANULES - 1) / GRANULES);

  logic                        entry_valid;
  writer_entry_t               entry;
  logic                        entry_error;
  logic          [QUEUE_W-1:0] queue_data;
  logic                        queue_uncorrectable;
  logic                        entry_pop;
  logic                        beat_sent;
  logic                        beat_ok;
  logic                        done_ok;
  logic                        done_push;
  logic                        done_room;
  logic                        push_ready;

  // The engine keeps enough entries free for the rows in flight. The header
  // fields share the last granule with the top data bits.
  pmt_ecc_fifo #(
      .WIDTH   (QUEUE_W),
      .DEPTH   (DEPTH),
      .GRANULES(GRANULES)
  ) u_beats (
      .clk          (clk),
      .reset        (reset),
      .in_valid     (push_valid),
      .in_ready     (push_ready),
      .in_data      (QUEUE_W'(push_entry)),
      .out_valid    (entry_valid),
      .out_ready    (entry_pop),
      .out_data     (queue_data),
      .out_error    (entry_error),
      .count        (count),
      .corrected    (queue_corrected),
      .uncorrectable(queue_uncorrectable)
  );

  assign entry = queue_data[ENTRY_W-1:0];

  if (QUEUE_W > ENTRY_W) begin : g_padding
    logic unused_padding;
    assign unused_padding = |queue_data[QUEUE_W-1:ENTRY_W];
  end

  // A beat with a double-bit error is sent with every sample invalid
  logic [DRAM_DATA_W-1:0] beat_data;

  always_comb begin
    beat_data = entry.data;
    if (entry_error) begin
      for (int sample = 0; sample < 16; sample ++) begin
        beat_data[16*sample+:16] = {10'd0, COARSE_INVALID_COUNT};
      end
    end
  end

  assign queue_error_pulse = entry_pop && entry_error;
  assign queue_error_token = entry.token;

  // Beats leave through a port stage, so that every field comes from a flop
  // and ready reaches them through one gate
  logic beat_valid;
  logic beat_ready;

  assign beat_valid = entry_valid && entry.beat && !beat_sent;

  pmt_port_stage #(
      .WIDTH(SERIES_W)
  ) u_series_port (
      .clk(clk),
      .reset(reset),
      .in_valid(beat_valid),
      .in_ready(beat_ready),
      .in_data({
        entry.token.beam, entry.token.block, entry.subband, entry.trial, entry.last, beat_data
      }),
      .out_valid(series_write.valid),
      .out_ready(series_write.ready),
      .out_data({
        series_write.beam,
        series_write.block,
        series_write.subband,
        series_write.trial,
        series_write.last,
        series_write.data
      })
  );

  // The done token waits until the port has handed every beat of its block
  // to pmt_mem, because a done token ahead of its last beat would release the
  // block before that write.
  assign beat_ok = !entry.beat || beat_sent || beat_ready;
  assign done_ok   = !entry.block_end || (done_room && (!entry.beat || beat_sent) && !series_write.valid);
  assign entry_pop = entry_valid && beat_ok && done_ok;
  assign done_push = entry_pop && entry.block_end;

  // A beat already sent waits here while its done token has no room
  always_ff @(posedge clk) begin
    if (reset) begin
      beat_sent <= 1'b0;
    end else if (entry_pop) begin
      beat_sent <= 1'b0;
    end else if (beat_valid && beat_ready) begin
      beat_sent <= 1'b1;
    end
  end

  pmt_port_stage #(
      .WIDTH($bits(block_token_t))
  ) u_done (
      .clk      (clk),
      .reset    (reset),
      .in_valid (done_push),
      .in_ready (done_room),
      .in_data  (entry.token),
      .out_valid(done.valid),
      .out_ready(done.ready),
      .out_data (done.token)
  );

  logic unused_status;
  assign unused_status = push_ready ^ queue_uncorrectable;

endmodule
