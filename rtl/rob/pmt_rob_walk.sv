// =============================================================================
// pmt_rob_walk.sv : walk that moves released buffers to the queue
// =============================================================================

module pmt_rob_walk
  import pmt_pkg::*;
  import pmt_rob_pkg::*;
#(
    localparam int SLOT_W = $clog2(ROB_WINDOW)
) (
    input  logic               clk,
    input  logic               reset,
    // Window
    input  seq_t               head         [NUM_BEAMS],
    input  logic               has_buffer   [NUM_BEAMS][ROB_WINDOW],
    input  logic               place_valid,
    input  beam_t              place_beam,
    input  logic               synced,
    input  logic               resync_fire,
    input  seq_t               resync_target,
    // Walk state
    output seq_t               walk         [NUM_BEAMS],
    output logic               jump         [NUM_BEAMS],
    output logic               walk_busy,
    // Step of this cycle
    output beam_t              walk_beam,
    output logic  [SLOT_W-1:0] walk_slot,
    output logic               walk_vacate
);

  localparam int WINDOW = ROB_WINDOW;

  // ---------------------------------------------------------------------------
  // Choice of beam, the beam of a pending placement first
  // ---------------------------------------------------------------------------
  logic [NUM_BEAMS-1:0] walk_request;
  logic [NUM_BEAMS-1:0] walk_grant;
  logic                 walk_go;
  logic                 walk_skip;
  seq_t                 resync_hold;

  always_comb begin
    walk_busy = 1'b0;
    for (int c = 0; c < NUM_BEAMS; c++) begin
      walk_request[c] = jump[c] || (walk[c] != head[c]);
      walk_busy |= jump[c];
    end
  end

  pmt_rr_arb #(
      .N(NUM_BEAMS)
  ) u_walk_arbiter (
      .clk    (clk),
      .reset  (reset),
      .request(walk_request),
      .accept (walk_go && !(place_valid && walk_request[place_beam])),
      .grant  (walk_grant)
  );

  always_comb begin
    // The grant is one-hot, so an OR of the masked indices encodes it without
    // the priority chain a loop of ifs would build
    walk_beam = '0;
    for (int c = 0; c < NUM_BEAMS; c++) begin
      walk_beam |= walk_grant[c] ? beam_t'(c) : '0;
    end
    if (place_valid && walk_request[place_beam]) begin
      walk_beam = place_beam;
    end
    walk_go   = |walk_request;
    walk_slot = walk[walk_beam][SLOT_W-1:0];
  end

  // ---------------------------------------------------------------------------
  // Skip straight to the head when no entry behind it holds a buffer
  // ---------------------------------------------------------------------------
  // Found for every beam at once, so that only one bit is selected
  logic [NUM_BEAMS-1:0] data_behind;

  always_comb begin
    for (int c = 0; c < NUM_BEAMS; c++) begin
      logic signed [SEQ_W-1:0] span;
      span           = sdiff(head[c], walk[c]);
      data_behind[c] = 1'b0;
      for (int i = 0; i < WINDOW; i++) begin
        logic [SLOT_W-1:0] slot;
        slot = walk[c][SLOT_W-1:0] + SLOT_W'(unsigned'(i));
        if ((jump[c] || span > i) && has_buffer[c][slot]) begin
          data_behind[c] = 1'b1;
        end
      end
    end
    walk_skip   = walk_go && !data_behind[walk_beam];
    walk_vacate = walk_go && data_behind[walk_beam];
  end

  // ---------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (reset) begin
      resync_hold <= '0;
      for (int c = 0; c < NUM_BEAMS; c++) begin
        walk[c] <= '0;
        jump[c] <= 1'b0;
      end
    end else begin
      if (walk_skip) begin
        if (jump[walk_beam]) begin
          jump[walk_beam] <= 1'b0;
          walk[walk_beam] <= resync_hold;
        end else begin
          walk[walk_beam] <= head[walk_beam];
        end
      end else if (walk_vacate) begin
        walk[walk_beam] <= walk[walk_beam] + 1'b1;
      end

      // The old epoch ends after the window, and the walk then starts the new one
      if (resync_fire) begin
        resync_hold <= resync_target;
        for (int c = 0; c < NUM_BEAMS; c++) begin
          if (synced) begin
            jump[c] <= 1'b1;
          end else begin
            walk[c] <= resync_target;
          end
        end
      end
    end
  end

endmodule
