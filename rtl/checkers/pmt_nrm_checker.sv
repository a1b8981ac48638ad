// =============================================================================
// pmt_nrm_checker.sv : slot, pool and spectrum rules of normalization
// =============================================================================

module pmt_nrm_checker
  import pmt_pkg::*;
(
    input logic                          clk,
    input logic                          reset,
    input logic                          slot_valid,
    input logic                          slot_ready,
    input slot_token_t                   slot_token,
    input logic                          read_valid,
    input logic                          read_data_valid,
    input logic                          response_room,
    input logic                          emit_push,
    input logic                          emit_room,
    input logic                          free_valid,
    input logic                          spectrum_valid,
    input logic                          spectrum_ready,
    input logic                          spectrum_last,
    input logic                          spectrum_invalid,
    input logic        [DRAM_DATA_W-1:0] spectrum_data,
    input logic                          fetching,
    input logic                          sweeping,
    input logic                          pipeline_write
);

  localparam int BEATS = NUM_CHANNELS / 32;
  localparam int OUTSTANDING_W = 16;
  localparam logic [OUTSTANDING_W-1:0] MOST_HELD = 1;
  localparam logic [7:0] LAST_BEAT = 8'(unsigned'(BEATS - 1));

  // ---------------------------------------------------------------------------
  // Slot tokens and pool buffers
  // ---------------------------------------------------------------------------
  logic [OUTSTANDING_W-1:0] buffers_held;

  always_ff @(posedge clk) begin
    if (reset) begin
      buffers_held <= '0;
    end else begin
      buffers_held <= buffers_held +
                      OUTSTANDING_W'(slot_valid && slot_ready && slot_token.has_buffer) -
                      OUTSTANDING_W'(free_valid);
    end
  end

  token_held :
  assert property (@(posedge clk) disable iff (reset)
                   slot_valid && !slot_ready |=> slot_valid && $stable(
      slot_token
  ));

  reads_only_while_fetching :
  assert property (@(posedge clk) disable iff (reset) read_valid |-> fetching);

  response_never_dropped :
  assert property (@(posedge clk) disable iff (reset) read_data_valid |-> response_room);

  emit_never_dropped :
  assert property (@(posedge clk) disable iff (reset) emit_push |-> emit_room);

  // A buffer is returned once, and only after its token was taken
  return_follows_token :
  assert property (@(posedge clk) disable iff (reset) free_valid |-> buffers_held != '0);

  one_buffer_held :
  assert property (@(posedge clk) disable iff (reset) buffers_held <= MOST_HELD);

  sweep_alone_on_write_port :
  assert property (@(posedge clk) disable iff (reset) !(sweeping && pipeline_write));

  // ---------------------------------------------------------------------------
  // Spectra
  // ---------------------------------------------------------------------------
  logic [7:0] beat;
  logic       invalid_seen;

  always_ff @(posedge clk) begin
    if (reset) begin
      beat         <= '0;
      invalid_seen <= 1'b0;
    end else if (spectrum_valid && spectrum_ready) begin
      beat         <= spectrum_last ? '0 : beat + 1'b1;
      invalid_seen <= !spectrum_last && (invalid_seen || spectrum_invalid);
    end
  end

  spectrum_held :
  assert property (@(posedge clk) disable iff (reset)
                   spectrum_valid && !spectrum_ready |=>
                   spectrum_valid && $stable(
      spectrum_data
  ) && $stable(
      spectrum_last
  ));

  last_on_final_beat :
  assert property (@(posedge clk) disable iff (reset)
                   spectrum_valid |-> spectrum_last == (beat == LAST_BEAT));

  invalid_sticky :
  assert property (@(posedge clk) disable iff (reset)
                   spectrum_valid && invalid_seen |-> spectrum_invalid);

endmodule
