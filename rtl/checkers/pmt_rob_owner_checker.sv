// =============================================================================
// pmt_rob_owner_checker.sv : a reorder buffer is held by one owner at a time
// =============================================================================

module pmt_rob_owner_checker
  import pmt_pkg::*;
(
    input logic                       clk,
    input logic                       reset,
    input logic                       candidate_valid,
    input buffer_t                    candidate,
    input logic                       take,
    input logic                       drop_release,
    input buffer_t                    drop_buffer,
    input logic                       queue_discard,
    input logic                       tag_head_error,
    input buffer_t                    tag_head_buffer,
    input logic                       free_accept,
    input buffer_t                    free_buffer,
    input logic                       repair,
    input logic    [POOL_BUFFERS-1:0] noted
);

  // Shadow of the held bits, kept from the takes and the releases
  logic [POOL_BUFFERS-1:0] shadow_held;

  always_ff @(posedge clk) begin
    if (reset) begin
      shadow_held <= '0;
    end else begin
      for (int b = 0; b < POOL_BUFFERS; b++) begin
        if ((drop_release && int'(drop_buffer) == b) || (free_accept && int'(free_buffer) == b) ||
            (queue_discard && !tag_head_error && int'(tag_head_buffer) == b) ||
            (repair && noted[b])) begin
          shadow_held[b] <= 1'b0;
        end else if (take && int'(candidate) == b) begin
          shadow_held[b] <= 1'b1;
        end
      end
    end
  end

  // A buffer free for three cycles with no take is offered
  for (genvar b = 0; b < POOL_BUFFERS; b++) begin : g_buffer
    logic [1:0] free_quiet;

    always_ff @(posedge clk) begin
      if (reset || take || shadow_held[b]) begin
        free_quiet <= '0;
      end else if (free_quiet != 2'd3) begin
        free_quiet <= free_quiet + 1'b1;
      end
    end

    free_offered :
    assert property (@(posedge clk) disable iff (reset) free_quiet == 2'd3 |-> candidate_valid);
  end

  offered_in_range :
  assert property (@(posedge clk) disable iff (reset)
                   candidate_valid |-> int'(candidate) < POOL_BUFFERS);

  taken_once :
  assert property (@(posedge clk) disable iff (reset)
                   take |-> candidate_valid && !shadow_held[candidate]);

endmodule
