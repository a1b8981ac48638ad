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
    pmt_token_if.source        done
);
  import pmt_pkg::*;
  import pmt_sb_pkg::*;

  localparam int DEPTH = 16;

  logic                entry_valid;
  writer_entry_t       entry;
  logic                entry_pop;
  logic                beat_sent;
  logic                beat_ok;
  logic                done_ok;
  logic                done_push;
  logic                done_room;
  logic                push_ready;
  logic          [1:0] done_count;
  logic                done_valid;

  // The engine keeps enough entries free for the rows in flight
  pmt_sync_fifo #(
      .WIDTH($bits(writer_entry_t)),
      .DEPTH(DEPTH)
  ) u_beats (
      .clk      (clk),
      .reset    (reset),
      .in_valid (push_valid),
      .in_ready (push_ready),
      .in_data  (push_entry),
      .out_valid(entry_valid),
      .out_ready(entry_pop),
      .out_data (entry),
      .count    (count)
  );

  assign series_write.valid   = !reset && entry_valid && entry.beat && !beat_sent;
  assign series_write.beam    = entry.token.beam;
  assign series_write.block   = entry.token.block;
  assign series_write.subband = entry.subband;
  assign series_write.trial   = entry.trial;
  assign series_write.last    = entry.last;
  assign series_write.data    = entry.data;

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
      .out_ready(done.ready && !reset),
      .out_data (done.token),
      .count    (done_count)
  );

  assign done.valid = !reset && done_valid;

  logic unused_status;
  assign unused_status = push_ready ^ (|done_count);

endmodule
