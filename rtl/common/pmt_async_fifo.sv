// =============================================================================
// pmt_async_fifo.sv : dual-clock FIFO with cross-domain reset handshake
// =============================================================================

module pmt_async_fifo #(
    parameter int WIDTH = 72,
    parameter int DEPTH_LOG2 = 5
) (
    // Write domain
    input  logic             wr_clk,
    input  logic             wr_reset,
    input  logic             wr_valid,
    output logic             wr_ready,
    input  logic [WIDTH-1:0] wr_data,
    output logic             wr_in_reset,

    // Read domain
    input  logic             rd_clk,
    input  logic             rd_reset,
    output logic             rd_valid,
    input  logic             rd_ready,
    output logic [WIDTH-1:0] rd_data,
    output logic             rd_in_reset
);

  localparam int DEPTH = 1 << DEPTH_LOG2;
  localparam int PTR_W = DEPTH_LOG2 + 1;
  localparam int PHASE_W = 2;

  // Gray pointers a whole FIFO apart differ in their two top bits only
  localparam logic [PTR_W-1:0] FULL_DIFFERENCE = PTR_W'(3) << (PTR_W - 2);

  // Phase distances seen by one side
  localparam logic [PHASE_W-1:0] LEVEL = 2'd0;
  localparam logic [PHASE_W-1:0] ONE_AHEAD = 2'd1;
  localparam logic [PHASE_W-1:0] TWO_APART = 2'd2;

  function automatic logic [PTR_W-1:0] to_gray(input logic [PTR_W-1:0] value);
    return value ^ (value >> 1);
  endfunction

  function automatic logic [PHASE_W-1:0] phase_to_gray(input logic [PHASE_W-1:0] value);
    return value ^ (value >> 1);
  endfunction

  function automatic logic [PHASE_W-1:0] phase_of(input logic [PHASE_W-1:0] gray);
    return {gray[1], gray[1] ^ gray[0]};
  endfunction

  // ---------------------------------------------------------------------------
  // Reset handshake
  // ---------------------------------------------------------------------------
  // Each side counts its handshake steps in a Gray phase, and a side steps
  // only in answer to the other, so every phase crosses one bit per step and
  // neither side ever compares the order of two bits. An even phase runs and
  // an odd one holds. A reset steers its own phase, never sets it, because a
  // reset of one side alone must not put the phases out of step.
  logic [PHASE_W-1:0] write_phase;
  logic [PHASE_W-1:0] write_phase_sync;
  logic [PHASE_W-1:0] read_phase;
  logic [PHASE_W-1:0] read_phase_sync;
  logic [PHASE_W-1:0] write_number;
  logic [PHASE_W-1:0] read_number;
  logic [PHASE_W-1:0] read_lead;
  logic [PHASE_W-1:0] write_lead;
  logic               write_step;
  logic               read_step;

  logic [  PTR_W-1:0] write_binary;
  logic [  PTR_W-1:0] write_gray;
  logic [  PTR_W-1:0] write_gray_sync;
  logic [  PTR_W-1:0] read_binary;
  logic [  PTR_W-1:0] read_gray;
  logic [  PTR_W-1:0] read_gray_sync;

  logic               write_fire;
  logic               write_clear;
  logic               read_fire;
  logic               full;
  logic               empty;

  // ---------------------------------------------------------------------------
  // Write domain
  // ---------------------------------------------------------------------------
  pmt_sync_bit #(
      .WIDTH(PHASE_W)
  ) u_read_phase_sync (
      .clk  (wr_clk),
      .reset(1'b0),
      .d    (read_phase),
      .q    (read_phase_sync)
  );

  pmt_sync_bit #(
      .WIDTH(PTR_W)
  ) u_read_pointer_sync (
      .clk  (wr_clk),
      .reset(1'b0),
      .d    (read_gray),
      .q    (read_gray_sync)
  );

  assign write_number = phase_of(write_phase);
  assign read_lead = phase_of(read_phase_sync) - write_number;

  // Step from an even phase in the first cycle after a reset or when the
  // read side has stepped first, and from an odd phase once the read side
  // holds in the same one. No step is taken in reset, because the
  // synchronizers may still carry power-up values there.
  logic write_reset_last;

  always_ff @(posedge wr_clk) begin
    write_reset_last <= wr_reset;
  end

  always_comb begin
    if (wr_reset) begin
      write_step = 1'b0;
    end else if (write_number[0]) begin
      write_step = read_lead == LEVEL;
    end else begin
      write_step = read_lead == ONE_AHEAD || (read_lead == LEVEL && write_reset_last);
    end
  end

  // The pointer clears on the step out of an odd phase, when the read side
  // holds with its own pointer at zero, and in every cycle of an even phase
  // that the read side has left, so that a phase pair from power-up which
  // reads as a finished handshake also finds the pointer at zero
  assign write_clear = write_number[0] ? write_step : read_lead != LEVEL;

  always_ff @(posedge wr_clk) begin
    if (write_step) begin
      write_phase <= phase_to_gray(write_number + 1'b1);
    end
  end

  assign full = (write_gray ^ read_gray_sync) == FULL_DIFFERENCE;
  assign wr_in_reset = wr_reset || write_reset_last || write_number[0] || read_lead != LEVEL;
  assign wr_ready = !wr_in_reset && !full;
  assign write_fire = wr_valid && wr_ready;

  always_ff @(posedge wr_clk) begin
    if (write_clear) begin
      write_binary <= '0;
      write_gray   <= '0;
    end else if (write_fire) begin
      write_binary <= write_binary + 1'b1;
      write_gray   <= to_gray(write_binary + 1'b1);
    end
  end

  // Storage in flops, written in the write domain only
  logic [WIDTH-1:0] storage[DEPTH];

  always_ff @(posedge wr_clk) begin
    if (write_fire) begin
      storage[write_binary[DEPTH_LOG2-1:0]] <= wr_data;
    end
  end

  // ---------------------------------------------------------------------------
  // Read domain
  // ---------------------------------------------------------------------------
  pmt_sync_bit #(
      .WIDTH(PHASE_W)
  ) u_write_phase_sync (
      .clk  (rd_clk),
      .reset(1'b0),
      .d    (write_phase),
      .q    (write_phase_sync)
  );

  pmt_sync_bit #(
      .WIDTH(PTR_W)
  ) u_write_pointer_sync (
      .clk  (rd_clk),
      .reset(1'b0),
      .d    (write_gray),
      .q    (write_gray_sync)
  );

  assign read_number = phase_of(read_phase);
  assign write_lead  = phase_of(write_phase_sync) - read_number;

  // Hold on a reset or on a step of the write side, and release out of
  // reset once the write side has stepped past the hold and its cleared
  // pointer has arrived. Only the step into the hold is taken in reset,
  // because the synchronizers may still carry power-up values there.
  logic far_apart;
  logic far_seen;

  always_comb begin
    if (read_number[0]) begin
      read_step = !rd_reset && ((write_lead == ONE_AHEAD && write_gray_sync == '0) ||
                                (far_apart && far_seen));
    end else begin
      read_step = rd_reset || write_lead == ONE_AHEAD;
    end
  end

  // Phases two apart arise only from power-up values. The read side then
  // leaves its hold and steps straight into the odd phase of the write side,
  // which it still sees one ahead, so no word is read in between. A join and
  // a clear on two consecutive write edges can read once as two apart, so
  // the lead must be seen twice.
  assign far_apart = write_lead == TWO_APART;

  always_ff @(posedge rd_clk) begin
    far_seen <= far_apart;
  end

  always_ff @(posedge rd_clk) begin
    if (read_step) begin
      read_phase <= phase_to_gray(read_number + 1'b1);
    end
  end

  assign empty = read_gray == write_gray_sync;
  assign rd_in_reset = rd_reset || read_number[0] || write_lead != LEVEL;
  assign rd_valid = !rd_in_reset && !empty;
  assign read_fire = rd_valid && rd_ready;
  assign rd_data = storage[read_binary[DEPTH_LOG2-1:0]];

  always_ff @(posedge rd_clk) begin
    if (rd_in_reset) begin
      read_binary <= '0;
      read_gray   <= '0;
    end else if (read_fire) begin
      read_binary <= read_binary + 1'b1;
      read_gray   <= to_gray(read_binary + 1'b1);
    end
  end

endmodule
