// =============================================================================
// pmt_sb1_checker.sv : handshake and bookkeeping rules of stage 1
// =============================================================================

module pmt_sb1_checker (
    input logic                                             clk,
    input logic                                             reset,
    input logic                                             tile_req_valid,
    input logic                                             tile_req_ready,
    input logic                  [                    31:0] tile_req_seq,
    input logic                                             tile_rsp_valid,
    input logic                                             response_pending,
    input logic                                             series_valid,
    input logic                                             series_ready,
    input logic                  [pmt_pkg::DRAM_DATA_W-1:0] series_data,
    input logic                                             series_last,
    input logic                                             done_valid,
    input logic                                             done_ready,
    input pmt_pkg::block_token_t                            done_token,
    input logic                                             log_valid,
    input logic                                             log_ready,
    input pmt_pkg::log_event_t                              log_entry,
    input logic                                             writer_push,
    input logic                  [                     4:0] writer_count,
    input logic                  [                     2:0] use_count_0,
    input logic                  [                     2:0] use_count_1,
    input logic                                             done_taken,
    input logic                                             done_bank,
    input logic                                             slot_release,
    input logic                                             release_loaded,
    input logic                                             writer_ready,
    input logic                                             descriptor_push,
    input logic                                             descriptor_ready,
    input logic                                             expect_push,
    input logic                                             expect_ready
);

  tile_request_held :
  assert property (@(posedge clk) disable iff (reset)
                   tile_req_valid && !tile_req_ready |=> tile_req_valid && $stable(
      tile_req_seq
  ));

  tile_response_expected :
  assert property (@(posedge clk) disable iff (reset) tile_rsp_valid |-> response_pending);

  series_beat_held :
  assert property (@(posedge clk) disable iff (reset)
                   series_valid && !series_ready |=> series_valid && $stable(
      series_data
  ) && $stable(
      series_last
  ));

  done_token_held :
  assert property (@(posedge clk) disable iff (reset) done_valid && !done_ready |=> done_valid && $stable(
      done_token
  ));

  log_event_held :
  assert property (@(posedge clk) disable iff (reset) log_valid && !log_ready |=> log_valid && $stable(
      log_entry
  ));

  writer_never_overflows :
  assert property (@(posedge clk) disable iff (reset) writer_push |-> writer_count < 5'd16);

  // Queues whose in_ready the design leaves unused
  writer_queue_never_full :
  assert property (@(posedge clk) disable iff (reset) writer_push |-> writer_ready);

  descriptor_queue_never_full :
  assert property (@(posedge clk) disable iff (reset) descriptor_push |-> descriptor_ready);

  expect_queue_never_full :
  assert property (@(posedge clk) disable iff (reset) expect_push |-> expect_ready);

  bank_use_never_underflows :
  assert property (@(posedge clk) disable iff (reset)
                   done_taken |-> (done_bank ? use_count_1 : use_count_0) != '0);

  released_slot_was_loaded :
  assert property (@(posedge clk) disable iff (reset) slot_release |-> release_loaded);

endmodule
