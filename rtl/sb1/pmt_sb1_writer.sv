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

  // Ports closed by reset follow it one cycle later from this flop, so that
  // no output depends on the reset input through logic
  logic reset_held;

  always_ff @(posedge clk) begin
    reset_held <= reset;
  end

  localparam int DEPTH = 16;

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
  logic          [        1:0] done_count;
  logic                        done_valid;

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
  always_comb begin
    series_write.data = entry.data;
    if (entry_error) begin
      for (int sample = 0; sample < 16; sample ++) begin
        series_write.data[16*sample+:16] = {10'd0, COARSE_INVALID_COUNT};
      end
    end
  end

  assign queue_error_pulse = entry_pop && entry_error;
  assign queue_error_token = entry.token;

  assign series_write.valid   = !reset_held && entry_valid && entry.beat && !beat_sent;
  assign series_write.beam    = entry.token.beam;
  assign series_write.block   = entry.token.block;
  assign series_write.subband = entry.subband;
  assign series_write.trial   = entry.trial;
  assign series_write.last    = entry.last;

  assign beat_ok   = !entry.beat || beat_sent || series_write.ready;
  assign done_ok   = !entry.block_end || done_room;
  assign entry_pop = entry_valid && beat_ok && done_ok;
  assign done_push = entry_pop && entry.block_end;

  // A beat already sent waits here while its done token has no room
  always_ff @(posedge clk) begin
    if (reset) begin
      beat_sent <= 1'b0;
    end else if (entry_pop) begin
      beat_sent <= 1'b0;
    end else if (series_write.valid && series_write.ready) begin
      beat_sent <= 1'b1;
    end
  end

  pmt_sync_fifo #(
      .WIDTH($bits(block_token_t)),
      .DEPTH(2)
  ) u_done (
      .clk      (clk),
      .reset    (reset),
      .in_valid (done_push),
      .in_ready (done_room),
      .in_data  (entry.token),
      .out_valid(done_valid),
      .out_ready(done.ready && !reset_held),
      .out_data (done.token),
      .count    (done_count)
  );

  assign done.valid = !reset_held && done_valid;

  logic unused_status;
  assign unused_status = push_ready ^ (|done_count) ^ queue_uncorrectable;

endmodule
