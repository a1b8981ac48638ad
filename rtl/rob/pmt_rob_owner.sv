// =============================================================================
// pmt_rob_owner.sv : held bits of the buffer pool and their releases
// =============================================================================

module pmt_rob_owner
  import pmt_pkg::*;
#(
    localparam int COUNT_W = $clog2(POOL_BUFFERS + 1)
) (
    input  logic                  clk,
    input  logic                  reset,
    // Take at a header lookup
    output logic                  candidate_valid,
    output buffer_t               candidate,
    input  logic                  take,
    // Release of a packet buffer that was not placed
    input  logic                  drop_release,
    input  buffer_t               drop_buffer,
    // Data queue
    input  logic                  queue_push,
    input  buffer_t               queue_push_buffer,
    input  logic                  queue_pop,
    input  logic                  queue_discard,
    input  logic                  queue_head_error,
    input  buffer_t               queue_head_buffer,
    input  logic                  tag_head_error,
    input  buffer_t               tag_head_buffer,
    input  logic    [COUNT_W-1:0] queue_count,
    // Tokens and returns
    input  logic                  token_taken,
    input  buffer_t               token_buffer,
    input  logic                  free_valid,
    input  buffer_t               free_buffer,
    output logic                  free_accept,
    output logic                  free_reject,
    // Repair after an entry lost in both copies
    output logic                  entry_lost,
    output logic                  noted_leave,
    output logic                  repair,
    output logic    [COUNT_W-1:0] repair_buffers
);

  localparam int SEARCH_W = 5;
  localparam int SEARCH_GROUP = 1 << SEARCH_W;
  localparam int SEARCH_GROUPS = (POOL_BUFFERS + SEARCH_GROUP - 1) / SEARCH_GROUP;
  localparam int INDEX_W = (SEARCH_GROUPS > 1) ? $clog2(SEARCH_GROUPS) : 1;

  logic    [POOL_BUFFERS-1:0] held;
  logic    [POOL_BUFFERS-1:0] queued;
  logic    [POOL_BUFFERS-1:0] at_consumer;
  logic    [POOL_BUFFERS-1:0] noted;
  logic    [     COUNT_W-1:0] noted_behind;
  logic                       repair_pending;
  logic    [     COUNT_W-1:0] lost_entries;

  // ---------------------------------------------------------------------------
  // Entries leaving the queue
  // ---------------------------------------------------------------------------
  // A dropped entry names its buffer through the copy. Only an entry lost in
  // both copies leaves without a buffer, and that buffer stays in the queue
  // bitmap until the repair.
  logic                       queue_leave;
  buffer_t                    leave_buffer;

  assign queue_leave = queue_pop && !(queue_head_error && tag_head_error);
  assign leave_buffer = queue_head_error ? tag_head_buffer : queue_head_buffer;
  assign entry_lost = queue_discard && tag_head_error;
  assign noted_leave = queue_pop && noted_behind != '0 && !entry_lost;

  assign free_accept = free_valid && at_consumer[free_buffer];
  assign free_reject = free_valid && !at_consumer[free_buffer];

  // Every entry queued at the loss has left once noted_behind runs out, so the
  // noted buffers still queued are exactly the lost ones
  assign repair = repair_pending && noted_behind == '0 && !entry_lost;
  assign repair_buffers = lost_entries;

  // ---------------------------------------------------------------------------
  // Held, queued and consumer bitmaps
  // ---------------------------------------------------------------------------
  function automatic logic [POOL_BUFFERS-1:0] one_hot(input logic enable, input buffer_t index);
    return enable ? POOL_BUFFERS'(1) << index : '0;
  endfunction

  logic [POOL_BUFFERS-1:0] held_set;
  logic [POOL_BUFFERS-1:0] held_clear;
  logic [POOL_BUFFERS-1:0] queued_set;
  logic [POOL_BUFFERS-1:0] queued_clear;
  logic [POOL_BUFFERS-1:0] consumer_set;
  logic [POOL_BUFFERS-1:0] consumer_clear;
  logic [POOL_BUFFERS-1:0] repaired;

  assign repaired = repair ? noted : '0;
  assign held_set = one_hot(take, candidate);
  assign held_clear = one_hot(
      drop_release, drop_buffer
  ) | one_hot(
      free_accept, free_buffer
  ) | one_hot(
      queue_discard && !tag_head_error, tag_head_buffer
  ) | repaired;
  assign queued_set = one_hot(queue_push, queue_push_buffer);
  assign queued_clear = one_hot(queue_leave, leave_buffer) | repaired;
  assign consumer_set = one_hot(token_taken, token_buffer);
  assign consumer_clear = one_hot(free_accept, free_buffer);

  always_ff @(posedge clk) begin
    if (reset) begin
      held           <= '0;
      queued         <= '0;
      at_consumer    <= '0;
      noted          <= '0;
      noted_behind   <= '0;
      repair_pending <= 1'b0;
      lost_entries   <= '0;
    end else begin
      held        <= (held | held_set) & ~held_clear;
      queued      <= (queued | queued_set) & ~queued_clear;
      at_consumer <= (at_consumer | consumer_set) & ~consumer_clear;

      // Loss in both copies, noted afresh at every loss
      if (queue_leave) begin
        noted[leave_buffer] <= 1'b0;
      end
      if (noted_leave) begin
        noted_behind <= noted_behind - 1'b1;
      end
      if (entry_lost) begin
        noted          <= queued;
        noted_behind   <= queue_count - 1'b1;
        repair_pending <= 1'b1;
        lost_entries   <= lost_entries + 1'b1;
      end
      if (repair) begin
        noted          <= '0;
        repair_pending <= 1'b0;
        lost_entries   <= '0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Lowest free buffer, searched in two registered stages
  // ---------------------------------------------------------------------------
  // The candidate is stale for two cycles after a take, because the stages
  // still hold the taken buffer as free.
  logic [SEARCH_GROUPS-1:0] group_free;
  logic [SEARCH_W-1:0] group_first[SEARCH_GROUPS];
  logic [1:0] settle;
  logic search_valid;
  buffer_t search_buffer;

  always_ff @(posedge clk) begin
    if (reset) begin
      group_free <= '0;
      for (int g = 0; g < SEARCH_GROUPS; g++) begin
        group_first[g] <= '0;
      end
    end else begin
      for (int g = 0; g < SEARCH_GROUPS; g++) begin
        logic [SEARCH_GROUP-1:0] free;
        logic [SEARCH_W-1:0] first;
        for (int i = 0; i < SEARCH_GROUP; i++) begin
          free[i] = (g * SEARCH_GROUP + i < POOL_BUFFERS) ? !held[(g*SEARCH_GROUP+i)%POOL_BUFFERS] : 1'b0;
        end
        first = '0;
        for (int i = SEARCH_GROUP - 1; i >= 0; i--) begin
          if (free[i]) begin
            first = SEARCH_W'(i);
          end
        end
        group_free[g]  <= |free;
        group_first[g] <= first;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (reset) begin
      search_valid  <= 1'b0;
      search_buffer <= '0;
      settle        <= 2'd2;
    end else begin
      logic [INDEX_W-1:0] group_index;
      group_index = '0;
      for (int g = SEARCH_GROUPS - 1; g >= 0; g--) begin
        if (group_free[g]) begin
          group_index = INDEX_W'(g);
        end
      end
      search_valid  <= |group_free;
      search_buffer <= buffer_t'({group_index, group_first[group_index]});
      if (take) begin
        settle <= 2'd2;
      end else if (settle != 2'd0) begin
        settle <= settle - 1'b1;
      end
    end
  end

  assign candidate_valid = search_valid && settle == 2'd0;
  assign candidate       = search_buffer;

endmodule
