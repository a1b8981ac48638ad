// =============================================================================
// pmt_rob_scan.sv : complete slots at the head of one beam
// =============================================================================

module pmt_rob_scan
  import pmt_pkg::*;
  import pmt_rob_pkg::*;
#(
    localparam int SLOT_W = $clog2(ROB_WINDOW)
) (
    input  logic                       clk,
    input  logic                       reset,
    // Window
    input  logic                       synced,
    input  seq_t                       time_base,
    input  seq_t                       head        [NUM_BEAMS],
    input  seq_t                       walk        [NUM_BEAMS],
    input  logic                       jump        [NUM_BEAMS],
    input  logic                       has_buffer  [NUM_BEAMS][ROB_WINDOW],
    input  logic  [CHANNEL_BLOCKS-1:0] present     [NUM_BEAMS][ROB_WINDOW],
    // Beam just written, scanned first
    input  logic                       request,
    input  beam_t                      request_beam,
    // New head
    output logic                       advance,
    output beam_t                      advance_beam,
    output seq_t                       advance_head
);

  localparam int WINDOW = ROB_WINDOW;

  // ---------------------------------------------------------------------------
  // Choice of beam, a requested one, else in turn
  // ---------------------------------------------------------------------------
  logic  scan_request;
  beam_t scan_request_beam;
  beam_t scan_turn;
  beam_t scan_beam;

  assign scan_beam = scan_request ? scan_request_beam : scan_turn;

  always_ff @(posedge clk) begin
    if (reset) begin
      scan_request      <= 1'b0;
      scan_request_beam <= '0;
      scan_turn         <= '0;
    end else begin
      scan_request <= request;
      if (request) begin
        scan_request_beam <= request_beam;
      end
      if (!scan_request) begin
        scan_turn <= (scan_turn == beam_t'(NUM_BEAMS - 1)) ? '0 : scan_turn + 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Sampled slots
  // ---------------------------------------------------------------------------
  // The slots are sampled in one cycle and the head moves in the next, and
  // only if nothing else moved it meanwhile. Slots at or after the head can
  // only gain blocks in between, so the sampled run is never too long.
  logic  [  SLOT_W:0] complete_run;
  logic               hold_valid;
  beam_t              hold_beam;
  seq_t               hold_head;
  logic  [WINDOW-1:0] hold_complete;

  always_ff @(posedge clk) begin
    if (reset) begin
      hold_valid    <= 1'b0;
      hold_beam     <= '0;
      hold_head     <= '0;
      hold_complete <= '0;
    end else begin
      logic signed [SEQ_W-1:0] lag;
      lag = sdiff(head[scan_beam], walk[scan_beam]);
      hold_valid <= synced && !jump[scan_beam];
      hold_beam  <= scan_beam;
      hold_head  <= head[scan_beam];
      for (int i = 0; i < WINDOW; i++) begin
        logic [SLOT_W-1:0] slot;
        slot = head[scan_beam][SLOT_W-1:0] + SLOT_W'(unsigned'(i));
        hold_complete[i] <= lag < WINDOW - i && has_buffer[scan_beam][slot]
            && &present[scan_beam][slot];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Head step
  // ---------------------------------------------------------------------------
  always_comb begin
    complete_run = (SLOT_W + 1)'(WINDOW);
    for (int i = WINDOW - 1; i >= 0; i--) begin
      if (!hold_complete[i]) begin
        complete_run = (SLOT_W + 1)'(i);
      end
    end
  end

  // The time base step wins over the scan
  assign advance = hold_valid && complete_run != '0 && head[hold_beam] == hold_head && !jump[hold_beam]
      && !(synced && sdiff(
      time_base, hold_head
  ) >= WINDOW);
  assign advance_beam = hold_beam;
  assign advance_head = hold_head + seq_t'(complete_run);

endmodule
