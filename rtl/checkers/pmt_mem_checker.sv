// =============================================================================
// pmt_mem_checker.sv : AXI bursts, ring guards and fatal state
// =============================================================================

module pmt_mem_checker
  import pmt_pkg::*;
  import pmt_mem_pkg::*;
(
    input logic clk,
    input logic reset,

    // AXI
    input logic [  DRAM_ID_W-1:0] awid,
    input logic [DRAM_ADDR_W-1:0] awaddr,
    input logic [            7:0] awlen,
    input logic [            2:0] awsize,
    input logic [            1:0] awburst,
    input logic                   awvalid,
    input logic                   awready,
    input logic [DRAM_DATA_W-1:0] wdata,
    input logic                   wlast,
    input logic                   wvalid,
    input logic                   wready,
    input logic [  DRAM_ID_W-1:0] arid,
    input logic [DRAM_ADDR_W-1:0] araddr,
    input logic [            7:0] arlen,
    input logic [            2:0] arsize,
    input logic [            1:0] arburst,
    input logic                   arvalid,
    input logic                   arready,
    input logic [  DRAM_ID_W-1:0] rid,
    input logic                   rlast,
    input logic                   rvalid,
    input logic                   rready,
    input logic                   fatal_error,

    // Issue and quarantine per ID
    input logic input_request,
    input logic series_request,
    input logic input_grant,
    input logic input_quarantined,
    input logic series_grant,
    input logic series_quarantined,
    input logic tile_issue,
    input logic tile_quarantined,
    input logic window_issue,
    input logic window_quarantined,

    // DRAM reads as classified, with the ring state they met
    input logic                      tile_read,
    input beam_t                     tile_beam,
    input block_t                    tile_block,
    input logic   [INPUT_SLOT_W-1:0] tile_slot,
    input logic                      window_read,
    input beam_t                     window_beam,
    input block_t                    window_block,
    input logic   [ RING_SLOT_W-1:0] window_slot,
    input logic   [ RING_SLOT_W-1:0] max_delay,
    input logic                      input_started[NUM_BEAMS],
    input block_t                    input_block  [NUM_BEAMS],
    input logic   [INPUT_SLOT_W-1:0] input_slot   [NUM_BEAMS],
    input logic                      grant1_active[NUM_BEAMS],
    input block_t                    grant1_block [NUM_BEAMS],
    input logic   [ RING_SLOT_W-1:0] series_slot  [NUM_BEAMS],
    input logic                      grant2_active[NUM_BEAMS],
    input block_t                    grant2_block [NUM_BEAMS]
);

  localparam int unsigned PAGE_BYTES = 4096;
  localparam int unsigned BEAT_BYTES = DRAM_DATA_W / 8;

  // ---------------------------------------------------------------------------
  // Bursts never cross 4 KB
  // ---------------------------------------------------------------------------
  read_within_page :
  assert property (@(posedge clk) disable iff (reset)
                   arvalid |-> 13'(araddr[11:0]) + (13'(arlen) + 13'd1) * 13'(BEAT_BYTES) <=
                               13'(PAGE_BYTES));

  write_within_page :
  assert property (@(posedge clk) disable iff (reset)
                   awvalid |-> 13'(awaddr[11:0]) + (13'(awlen) + 13'd1) * 13'(BEAT_BYTES) <=
                               13'(PAGE_BYTES));

  // ---------------------------------------------------------------------------
  // Burst shapes per ID
  // ---------------------------------------------------------------------------
  read_shape :
  assert property (@(posedge clk) disable iff (reset)
                   arvalid |-> arsize == AXI_SIZE_BEAT && arburst == AXI_BURST_INCR &&
                               araddr[4:0] == '0 &&
                               ((arid == AXI_ID_TILE && arlen == 8'd3) ||
                                (arid == AXI_ID_WINDOW && arlen <= 8'd3)));

  write_shape :
  assert property (@(posedge clk) disable iff (reset)
                   awvalid |-> awsize == AXI_SIZE_BEAT && awburst == AXI_BURST_INCR &&
                               awaddr[4:0] == '0 &&
                               ((awid == AXI_ID_INPUT && awlen == 8'(unsigned'(SPECTRUM_BEATS - 1))) ||
                                (awid == AXI_ID_SERIES && awlen == 8'd1)));

  // ---------------------------------------------------------------------------
  // Handshakes
  // ---------------------------------------------------------------------------
  read_address_held :
  assert property (@(posedge clk) disable iff (reset) arvalid && !arready |=> arvalid && $stable(
      arid
  ) && $stable(
      araddr
  ) && $stable(
      arlen
  ));

  write_address_held :
  assert property (@(posedge clk) disable iff (reset) awvalid && !awready |=> awvalid && $stable(
      awid
  ) && $stable(
      awaddr
  ) && $stable(
      awlen
  ));

  write_data_held :
  assert property (@(posedge clk) disable iff (reset) wvalid && !wready |=> wvalid && $stable(
      wdata
  ) && $stable(
      wlast
  ));

  // ---------------------------------------------------------------------------
  // The write channel is granted round robin per burst
  // ---------------------------------------------------------------------------
  logic granted;
  logic last_series;

  always_ff @(posedge clk) begin
    if (reset) begin
      granted     <= 1'b0;
      last_series <= 1'b0;
    end else if (input_grant || series_grant) begin
      granted     <= 1'b1;
      last_series <= series_grant;
    end
  end

  write_round_robin :
  assert property (@(posedge clk) disable iff (reset)
                   granted && input_request && series_request && (input_grant || series_grant)
                   |-> series_grant != last_series);

  // ---------------------------------------------------------------------------
  // Outstanding reads per ID
  // ---------------------------------------------------------------------------
  // Counted from the port's take to the last beat accepted at the DRAM port,
  // which comes before the port sees it, so the count never exceeds the port's.
  logic [OUTSTANDING_W:0] tile_outstanding;
  logic [OUTSTANDING_W:0] window_outstanding;
  logic                   tile_complete;
  logic                   window_complete;

  assign tile_complete = rvalid && rready && rlast && rid == AXI_ID_TILE && tile_outstanding != '0;
  assign window_complete = rvalid && rready && rlast && rid == AXI_ID_WINDOW &&
                           window_outstanding != '0;

  always_ff @(posedge clk) begin
    if (reset) begin
      tile_outstanding   <= '0;
      window_outstanding <= '0;
    end else begin
      tile_outstanding <= tile_outstanding + (OUTSTANDING_W + 1)'(tile_issue) -
                          (OUTSTANDING_W + 1)'(tile_complete);
      window_outstanding <= window_outstanding + (OUTSTANDING_W + 1)'(window_issue) -
                            (OUTSTANDING_W + 1)'(window_complete);
    end
  end

  tile_outstanding_limit :
  assert property (@(posedge clk) disable iff (reset)
                   tile_outstanding <= (OUTSTANDING_W + 1)'(MAX_OUTSTANDING));

  window_outstanding_limit :
  assert property (@(posedge clk) disable iff (reset)
                   window_outstanding <= (OUTSTANDING_W + 1)'(MAX_OUTSTANDING));

  // ---------------------------------------------------------------------------
  // A quarantined ID and the fatal state issue nothing new
  // ---------------------------------------------------------------------------
  input_held_in_quarantine :
  assert property (@(posedge clk) disable iff (reset)
                   input_grant |-> !input_quarantined && !fatal_error);

  series_held_in_quarantine :
  assert property (@(posedge clk) disable iff (reset)
                   series_grant |-> !series_quarantined && !fatal_error);

  tile_held_in_quarantine :
  assert property (@(posedge clk) disable iff (reset)
                   tile_issue |-> !tile_quarantined && !fatal_error);

  window_held_in_quarantine :
  assert property (@(posedge clk) disable iff (reset)
                   window_issue |-> !window_quarantined && !fatal_error);

  fatal_sticky :
  assert property (@(posedge clk) disable iff (reset) fatal_error |=> fatal_error);

  // ---------------------------------------------------------------------------
  // Ring guards: a DRAM read stays within the reader's history and never
  // meets the slot its writer is filling
  // ---------------------------------------------------------------------------
  tile_guard :
  assert property (@(posedge clk) disable iff (reset)
                   tile_read |-> grant1_active[tile_beam] &&
                                 grant1_block[tile_beam] - tile_block <= block_t'(INPUT_HISTORY_BLOCKS));

  tile_not_written :
  assert property (@(posedge clk) disable iff (reset)
                   tile_read && input_started[tile_beam] && input_block[tile_beam] != tile_block
                   |-> input_slot[tile_beam] != tile_slot);

  window_guard :
  assert property (@(posedge clk) disable iff (reset)
                   window_read |-> grant2_active[window_beam] &&
                                   grant2_block[window_beam] - window_block <= block_t'(max_delay));

  window_not_written :
  assert property (@(posedge clk) disable iff (reset)
                   window_read && grant1_active[window_beam] |-> series_slot[window_beam] != window_slot);

endmodule
