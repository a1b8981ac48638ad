// =============================================================================
// rob_owner_formal.sv : exclusive ownership of reorder buffers
// =============================================================================

module rob_owner_formal
  import pmt_pkg::*;
#(
    localparam int COUNT_W = $clog2(POOL_BUFFERS + 1)
) (
    input logic                  clk,
    input logic                  reset,
    input logic                  take,
    input logic                  drop_release,
    input buffer_t               drop_buffer,
    input logic                  queue_push,
    input buffer_t               queue_push_buffer,
    input logic                  queue_pop,
    input logic                  queue_discard,
    input logic                  queue_head_error,
    input buffer_t               queue_head_buffer,
    input logic                  tag_head_error,
    input buffer_t               tag_head_buffer,
    input logic    [COUNT_W-1:0] queue_count,
    input logic                  token_taken,
    input buffer_t               token_buffer,
    input logic                  free_valid,
    input buffer_t               free_buffer,
    input buffer_t               watched
);

  // The solver starts from reset
  logic started = 1'b0;

  always_ff @(posedge clk) started <= 1'b1;

  always_comb begin
    if (!started) assume (reset);
  end

  logic                  candidate_valid;
  buffer_t               candidate;
  logic                  free_accept;

  // Repair outputs are outside the property
  /* verilator lint_off UNUSEDSIGNAL */
  logic                  free_reject;
  logic                  entry_lost;
  logic                  noted_leave;
  logic                  repair;
  logic    [COUNT_W-1:0] repair_buffers;
  /* verilator lint_on UNUSEDSIGNAL */

  pmt_rob_owner u_owner (
      .clk              (clk),
      .reset            (reset),
      .candidate_valid  (candidate_valid),
      .candidate        (candidate),
      .take             (take),
      .drop_release     (drop_release),
      .drop_buffer      (drop_buffer),
      .queue_push       (queue_push),
      .queue_push_buffer(queue_push_buffer),
      .queue_pop        (queue_pop),
      .queue_discard    (queue_discard),
      .queue_head_error (queue_head_error),
      .queue_head_buffer(queue_head_buffer),
      .tag_head_error   (tag_head_error),
      .tag_head_buffer  (tag_head_buffer),
      .queue_count      (queue_count),
      .token_taken      (token_taken),
      .token_buffer     (token_buffer),
      .free_valid       (free_valid),
      .free_buffer      (free_buffer),
      .free_accept      (free_accept),
      .free_reject      (free_reject),
      .entry_lost       (entry_lost),
      .noted_leave      (noted_leave),
      .repair           (repair),
      .repair_buffers   (repair_buffers)
  );

  // A take needs an offered buffer. An entry lost in both copies is left out,
  // because its repair releases buffers named only inside the owner.
  always_comb begin
    if (take) assume (candidate_valid);
    assume (!(queue_discard && tag_head_error));
  end

  // ---------------------------------------------------------------------------
  // Watched buffer
  // ---------------------------------------------------------------------------
  // Any one buffer, held from its take until a release names it at the ports
  buffer_t watched_last;
  logic    watched_held;

  always_ff @(posedge clk) watched_last <= watched;

  always_comb begin
    assume (int'(watched) < POOL_BUFFERS);
    if (started) assume (watched == watched_last);
  end

  always_ff @(posedge clk) begin
    if (reset) begin
      watched_held <= 1'b0;
    end else if ((drop_release && drop_buffer == watched) ||
                 (free_accept && free_buffer == watched) ||
                 (queue_discard && tag_head_buffer == watched)) begin
      watched_held <= 1'b0;
    end else if (take && candidate == watched) begin
      watched_held <= 1'b1;
    end
  end

  offered_in_range :
  assert property (@(posedge clk) disable iff (reset) !candidate_valid || int'(candidate) < POOL_BUFFERS);

  taken_once :
  assert property (@(posedge clk) disable iff (reset) !(take && candidate == watched && watched_held));

endmodule
