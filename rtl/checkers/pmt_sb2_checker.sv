// =============================================================================
// pmt_sb2_checker.sv : handshake and window rules of stage 2
// =============================================================================

module pmt_sb2_checker (
    input logic                         clk,
    input logic                         reset,
    input logic                         req_valid,
    input logic                         req_ready,
    input logic                  [31:0] req_first_seq,
    input logic                  [ 2:0] req_beats,
    input logic                  [ 7:0] req_tag,
    input logic                         rsp_valid,
    input logic                         rsp_last,
    input logic                         fine_valid,
    input logic                         fine_ready,
    input pmt_pkg::fine_sample_t        fine_value,
    input logic                         fine_last,
    input logic                         done_valid,
    input logic                         done_ready,
    input pmt_pkg::block_token_t        done_token,
    input logic                         log_valid,
    input logic                         log_ready,
    input pmt_pkg::log_event_t          log_entry,
    input logic                         busy,
    input logic                         slot_free,
    input logic                         free_started
);

  logic [7:0] outstanding;

  always_ff @(posedge clk) begin
    if (reset) begin
      outstanding <= '0;
    end else begin
      outstanding <= outstanding + 8'(req_valid && req_ready) - 8'(rsp_valid && rsp_last);
    end
  end

  window_request_held :
  assert property (@(posedge clk) disable iff (reset) req_valid && !req_ready |=> req_valid && $stable(
      req_first_seq
  ) && $stable(
      req_tag
  ));

  window_request_aligned :
  assert property (@(posedge clk) disable iff (reset)
                   req_valid |-> req_first_seq[3:0] == 4'd0 && (req_beats == 3'd3 || req_beats == 3'd4));

  window_response_expected :
  assert property (@(posedge clk) disable iff (reset) rsp_valid |-> outstanding != '0);

  fine_sample_held :
  assert property (@(posedge clk) disable iff (reset) fine_valid && !fine_ready |=> fine_valid && $stable(
      fine_value
  ) && $stable(
      fine_last
  ));

  invalid_sample_empty :
  assert property (@(posedge clk) disable iff (reset)
                   fine_valid && fine_value.invalid |-> fine_value[25:0] == '0);

  done_token_held :
  assert property (@(posedge clk) disable iff (reset) done_valid && !done_ready |=> done_valid && $stable(
      done_token
  ));

  log_event_held :
  assert property (@(posedge clk) disable iff (reset) log_valid && !log_ready |=> log_valid && $stable(
      log_entry
  ));

  freed_slot_was_started :
  assert property (@(posedge clk) disable iff (reset) slot_free |-> free_started && busy);

endmodule
