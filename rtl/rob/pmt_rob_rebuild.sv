// =============================================================================
// pmt_rob_rebuild.sv : return of quarantined buffers to the pool
// =============================================================================

module pmt_rob_rebuild
  import pmt_pkg::*;
#(
    localparam int COUNT_W = $clog2(POOL_BUFFERS + 1)
) (
    input logic clk,
    input logic reset,

    // Pool accounting
    input logic [ BUFFER_W:0] buffers_used,
    input logic [ BUFFER_W:0] pool_cleared,
    input logic [COUNT_W-1:0] free_count,
    input logic               spare_held,
    input logic               buffer_taken,
    input logic               free_discard,
    input logic               queue_discard,
    input logic               reports_pending,

    // Rebuild
    output logic               rebuild,
    output logic [COUNT_W-1:0] rebuild_buffers
);

  // ---------------------------------------------------------------------------
  // Quarantined buffers
  // ---------------------------------------------------------------------------
  logic [COUNT_W-1:0] quarantined;

  always_ff @(posedge clk) begin
    if (reset || rebuild) begin
      quarantined <= '0;
    end else begin
      quarantined <= quarantined + COUNT_W'(free_discard) + COUNT_W'(queue_discard);
    end
  end

  // ---------------------------------------------------------------------------
  // Rebuild once no buffer is held
  // ---------------------------------------------------------------------------
  // Every buffer used since reset is then free, quarantined or the spare, so
  // the free list can be dropped and every buffer handed out again as never
  // used. No buffer number has to be found.
  logic pool_idle;

  assign pool_idle = 32'(buffers_used) == 32'(free_count) + 32'(quarantined) + 32'(spare_held);

  assign rebuild = pool_idle && quarantined != '0 && int'(pool_cleared) == POOL_BUFFERS &&
                   !buffer_taken && !free_discard && !queue_discard && !reports_pending;
  assign rebuild_buffers = quarantined;

endmodule
