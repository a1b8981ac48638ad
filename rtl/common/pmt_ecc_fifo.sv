// =============================================================================
// pmt_ecc_fifo.sv : single-clock FIFO in a SECDED RAM
// =============================================================================

// The scrub outputs of the RAM are left open, because the FIFO does not scrub
/* verilator lint_off PINCONNECTEMPTY */

module pmt_ecc_fifo #(
    parameter  int WIDTH          = 32,
    parameter  int DEPTH          = 32,
    parameter  int MACRO_MIN_BITS = 0,
    parameter  int GRANULES       = 1,
    localparam int COUNT_W        = $clog2(DEPTH + 1)
) (
    input  logic               clk,
    input  logic               reset,
    input  logic               in_valid,
    output logic               in_ready,
    input  logic [  WIDTH-1:0] in_data,
    output logic               out_valid,
    input  logic               out_ready,
    output logic [  WIDTH-1:0] out_data,
    output logic               out_error,
    output logic [COUNT_W-1:0] count,
    output logic               corrected,
    output logic               uncorrectable
);

  localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  // The output stage has a slot for every entry on its way out of the RAM,
  // and three slots cover the write, read and capture cycles of that path
  localparam int STAGE = 3;
  localparam int STAGE_W = 2;
  localparam int GRANULE_W = WIDTH / GRANULES;
  localparam int LEVEL_W = 3;

  // Bits past the last whole granule would be dropped without a word
  if (WIDTH % GRANULES != 0) begin : g_width_check
    $error("pmt_ecc_fifo: WIDTH %0d is not a multiple of GRANULES %0d", WIDTH, GRANULES);
  end

  logic [  ADDR_W-1:0] write_pointer;
  logic [  ADDR_W-1:0] read_pointer;
  logic [ COUNT_W-1:0] stored;
  logic                landing;
  logic                push;
  logic                pop;
  logic                bypass;
  logic                ram_write;
  logic                fetch;
  logic [ LEVEL_W-1:0] kept;
  logic [ STAGE_W-1:0] landing_slot;
  logic [   WIDTH-1:0] ram_data;
  logic [GRANULES-1:0] ram_corrected;
  logic [GRANULES-1:0] ram_uncorrectable;

  logic [   WIDTH-1:0] stage_data        [STAGE];
  logic                stage_error       [STAGE];
  logic [ STAGE_W-1:0] stage_head;
  logic [ STAGE_W-1:0] stage_tail;
  logic [ LEVEL_W-1:0] stage_count;

  function automatic logic [ADDR_W-1:0] advance(input logic [ADDR_W-1:0] pointer);
    return (pointer == ADDR_W'(unsigned'(DEPTH - 1))) ? '0 : pointer + 1'b1;
  endfunction

  function automatic logic [STAGE_W-1:0] advance_stage(input logic [STAGE_W-1:0] pointer);
    return (pointer == STAGE_W'(unsigned'(STAGE - 1))) ? '0 : pointer + 1'b1;
  endfunction

  // ---------------------------------------------------------------------------
  // Routing
  // ---------------------------------------------------------------------------
  // A push goes straight to the output stage when every older entry has left
  // the RAM. A read reserves its slot when it is issued, and its word fills
  // the slot two cycles later, before the slot reaches the head.
  assign in_ready  = count != COUNT_W'(DEPTH);
  assign out_valid = stage_count != '0 && !(landing && landing_slot == stage_head);
  assign push      = in_valid && in_ready;
  assign pop       = out_valid && out_ready;
  assign kept      = stage_count - LEVEL_W'(pop);
  assign bypass    = push && stored == '0 && kept < LEVEL_W'(STAGE);
  assign ram_write = push && !bypass;
  assign fetch     = stored != '0 && kept < LEVEL_W'(STAGE);

  always_ff @(posedge clk) begin
    if (reset) begin
      write_pointer <= '0;
      read_pointer  <= '0;
      stored        <= '0;
      landing       <= 1'b0;
      stage_head    <= '0;
      stage_tail    <= '0;
      stage_count   <= '0;
      count         <= '0;
    end else begin
      if (ram_write) begin
        write_pointer <= advance(write_pointer);
      end
      if (fetch) begin
        read_pointer <= advance(read_pointer);
      end
      stored  <= stored + COUNT_W'(ram_write) - COUNT_W'(fetch);
      landing <= fetch;

      if (pop) begin
        stage_head <= advance_stage(stage_head);
      end
      if (fetch || bypass) begin
        stage_tail <= advance_stage(stage_tail);
      end
      stage_count <= kept + LEVEL_W'(fetch || bypass);
      count       <= count + COUNT_W'(push) - COUNT_W'(pop);
    end
  end

  // ---------------------------------------------------------------------------
  // Output stage
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (fetch) begin
      landing_slot <= stage_tail;
    end
    if (landing) begin
      stage_data[landing_slot]  <= ram_data;
      stage_error[landing_slot] <= |ram_uncorrectable;
    end
    if (bypass) begin
      stage_data[stage_tail]  <= in_data;
      stage_error[stage_tail] <= 1'b0;
    end
  end

  assign out_data      = stage_data[stage_head];
  assign out_error     = stage_error[stage_head];
  assign corrected     = landing && |ram_corrected;
  assign uncorrectable = landing && |ram_uncorrectable;

  // ---------------------------------------------------------------------------
  // Storage
  // ---------------------------------------------------------------------------
  // A wide word is coded in granules, which keeps the encoder shallow
  for (genvar granule = 0; granule < GRANULES; granule++) begin : g_granule
    pmt_ecc_ram #(
        .DATA_W        (GRANULE_W),
        .DEPTH         (DEPTH),
        .MACRO_MIN_BITS(MACRO_MIN_BITS),
        .SCRUB         (1'b0)
    ) u_ram (
        .clk                (clk),
        .reset              (reset),
        .write_enable       (ram_write),
        .write_address      (write_pointer),
        .write_data         (in_data[granule*GRANULE_W+:GRANULE_W]),
        .read_enable        (fetch),
        .read_address       (read_pointer),
        .read_data          (ram_data[granule*GRANULE_W+:GRANULE_W]),
        .read_corrected     (ram_corrected[granule]),
        .read_uncorrectable (ram_uncorrectable[granule]),
        .scrub_tick         (1'b0),
        .scrub_corrected    (),
        .scrub_uncorrectable()
    );
  end

endmodule
