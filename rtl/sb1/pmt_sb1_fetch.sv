// =============================================================================
// pmt_sb1_fetch.sv : stage-1 token intake and tile reads
// =============================================================================

module pmt_sb1_fetch (
    input logic clk,
    input logic reset,
    input logic enable,

    pmt_token_if.sink       token,
    pmt_tile_read_if.client tile_read,

    // Plan headers
    input logic       bank_valid  [2],
    input logic [7:0] tile_history[2][pmt_sb_pkg::TILES],

    // Tile buffer writes
    output logic                            tile_write,
    output logic [                     3:0] tile_write_bank,
    output logic [                     6:0] tile_write_address,
    output logic [pmt_pkg::DRAM_DATA_W-1:0] tile_write_data,

    // Slots towards the compute engine
    output logic                                           slot_loaded [2],
    output pmt_pkg::block_token_t                          slot_token  [2],
    output logic                  [pmt_sb_pkg::TILE_W-1:0] slot_tile   [2],
    output logic                  [                   7:0] slot_history[2],
    output logic                                           slot_invalid[2],
    output logic                                           slot_no_plan[2],
    input  logic                                           slot_release,
    input  logic                                           release_slot,

    // Events
    output logic           accept_valid,
    output logic           accept_bank,
    output logic           invalid_read_pulse,
    output pmt_pkg::beam_t invalid_read_beam
);
  import pmt_pkg::*;
  import pmt_sb_pkg::*;

  // Ports closed by reset follow it one cycle later from this flop, so that
  // no output depends on the reset input through logic
  logic reset_held;

  always_ff @(posedge clk) begin
    reset_held <= reset;
  end

  typedef enum logic [1:0] {
    SLOT_FREE,
    SLOT_LOADING,
    SLOT_LOADED
  } slot_state_t;

  // ---------------------------------------------------------------------------
  // Token intake
  // ---------------------------------------------------------------------------
  logic                      has_token;
  block_token_t              current;
  logic                      current_no_plan;
  logic         [TILE_W-1:0] tile;
  slot_state_t               state           [2];
  logic                      request_slot;
  logic                      issuing;
  logic         [       8:0] request_count;
  logic         [       8:0] request_last;
  seq_t                      request_seq;
  logic                      start_tile;
  logic                      request_done;
  logic         [       7:0] history;

  assign token.ready = !reset_held && enable && !has_token;
  assign accept_valid = token.valid && token.ready;
  assign accept_bank = token.token.bank;

  assign history    = (tile_history[current.bank][tile] > 8'(MAX_TILE_HISTORY)) ?
                      8'(MAX_TILE_HISTORY) : tile_history[current.bank][tile];
  assign start_tile = has_token && !issuing && state[request_slot] == SLOT_FREE;

  // Requests leave through a port stage, so that the request fields come from
  // flops and req_ready reaches them through one gate
  logic request_ready;

  pmt_port_stage #(
      .WIDTH(BEAM_W + SEQ_W + TILE_W)
  ) u_request_port (
      .clk      (clk),
      .reset    (reset),
      .in_valid (issuing),
      .in_ready (request_ready),
      .in_data  ({current.beam, request_seq, tile}),
      .out_valid(tile_read.req_valid),
      .out_ready(tile_read.req_ready),
      .out_data ({tile_read.req_beam, tile_read.req_seq, tile_read.req_tile})
  );

  assign request_done = issuing && request_ready && request_count == request_last;

  always_ff @(posedge clk) begin
    if (reset) begin
      has_token       <= 1'b0;
      current         <= '0;
      current_no_plan <= 1'b0;
      tile            <= '0;
      request_slot    <= 1'b0;
      issuing         <= 1'b0;
      request_count   <= '0;
      request_last    <= '0;
      request_seq     <= '0;
    end else begin
      if (accept_valid) begin
        has_token       <= 1'b1;
        current         <= token.token;
        current_no_plan <= !bank_valid[token.token.bank];
        tile            <= '0;
      end

      if (start_tile && !current_no_plan) begin
        issuing       <= 1'b1;
        request_count <= '0;
        request_last  <= 9'(history) + 9'(BLOCK_SPECTRA - 1);
        request_seq   <= {current.block, 5'd0} - seq_t'(history);
      end else if (request_done) begin
        issuing <= 1'b0;
      end else if (issuing && request_ready) begin
        request_count <= request_count + 1'b1;
        request_seq   <= request_seq + 1'b1;
      end

      if ((start_tile && current_no_plan) || request_done) begin
        request_slot <= !request_slot;
        tile         <= tile + 1'b1;
        if (tile == TILE_W'(TILES - 1)) begin
          has_token <= 1'b0;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Slot bookkeeping
  // ---------------------------------------------------------------------------
  logic       response_slot;
  logic       response_pending;
  logic       expect_push;
  logic       expect_ready;
  logic       response_done;
  logic [1:0] expect_count;

  assign expect_push = start_tile && !current_no_plan;

  always_ff @(posedge clk) begin
    if (reset) begin
      for (int s = 0; s < 2; s++) begin
        state[s]        <= SLOT_FREE;
        slot_token[s]   <= '0;
        slot_tile[s]    <= '0;
        slot_history[s] <= '0;
        slot_invalid[s] <= 1'b0;
        slot_no_plan[s] <= 1'b0;
      end
    end else begin
      if (start_tile) begin
        state[request_slot]        <= current_no_plan ? SLOT_LOADED : SLOT_LOADING;
        slot_token[request_slot]   <= current;
        slot_tile[request_slot]    <= tile;
        slot_history[request_slot] <= current_no_plan ? 8'd0 : history;
        slot_invalid[request_slot] <= 1'b0;
        slot_no_plan[request_slot] <= current_no_plan;
      end
      if (tile_read.rsp_valid && tile_read.rsp_invalid) begin
        slot_invalid[response_slot] <= 1'b1;
      end
      if (response_done) begin
        state[response_slot] <= SLOT_LOADED;
      end
      if (slot_release) begin
        state[release_slot] <= SLOT_FREE;
      end
    end
  end

  always_comb begin
    for (int s = 0; s < 2; s++) begin
      slot_loaded[s] = state[s] == SLOT_LOADED;
    end
  end

  // Slots whose reads are outstanding, oldest first
  pmt_sync_fifo #(
      .WIDTH(1),
      .DEPTH(2)
  ) u_expect (
      .clk      (clk),
      .reset    (reset),
      .in_valid (expect_push),
      .in_ready (expect_ready),
      .in_data  (request_slot),
      .out_valid(response_pending),
      .out_ready(response_done),
      .out_data (response_slot),
      .count    (expect_count)
  );

  // ---------------------------------------------------------------------------
  // Responses into the tile buffer
  // ---------------------------------------------------------------------------
  logic        [8:0] response_count;
  logic        [1:0] response_beat;
  logic signed [8:0] response_time;
  logic signed [8:0] response_row_time;
  logic        [3:0] response_row;

  assign response_time = $signed(response_count) - $signed({1'b0, slot_history[response_slot]});
  assign response_row_time = response_time >>> 4;
  assign response_row = 4'(9'sd1 - response_row_time);
  assign response_done     = tile_read.rsp_valid && tile_read.rsp_last
                             && response_count == 9'(slot_history[response_slot]) + 9'(BLOCK_SPECTRA - 1);

  always_ff @(posedge clk) begin
    if (reset) begin
      response_count <= '0;
      response_beat  <= '0;
    end else if (tile_read.rsp_valid) begin
      response_beat <= response_beat + 1'b1;
      if (tile_read.rsp_last) begin
        response_beat  <= '0;
        response_count <= response_done ? '0 : response_count + 1'b1;
      end
    end
  end

  // The write bus leaves from flops, so the beat reaches the tile buffer one
  // cycle after the response
  always_ff @(posedge clk) begin
    if (reset) begin
      tile_write <= 1'b0;
    end else begin
      tile_write <= tile_read.rsp_valid;
    end
  end

  always_ff @(posedge clk) begin
    tile_write_bank    <= response_time[3:0];
    tile_write_address <= {response_slot, response_row, response_beat};
    tile_write_data    <= tile_read.rsp_data;
  end

  assign invalid_read_pulse = tile_read.rsp_valid && tile_read.rsp_invalid;
  assign invalid_read_beam  = slot_token[response_slot].beam;

  // The expect queue has two places for two slots, so it never refuses
  logic unused_expect;
  assign unused_expect = expect_ready ^ (|expect_count);

endmodule
