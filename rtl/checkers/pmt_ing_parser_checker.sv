// =============================================================================
// pmt_ing_parser_checker.sv : frame tracking rules of the ingest parser
// =============================================================================

module pmt_ing_parser_checker (
    input logic clk,
    input logic reset,
    input logic word_valid,
    input logic word_start,
    input logic in_frame,
    input logic abort,
    input logic decide,
    input logic payload_valid,
    input logic done_pending,
    input logic abort_done
);

  // The MAC side marks a start only after a last beat or its own reset, and
  // its reset empties the FIFO through the core side first.
  start_only_between_frames :
  assert property (@(posedge clk) disable iff (reset) word_valid && word_start |-> !in_frame);

  no_word_while_fifo_resets :
  assert property (@(posedge clk) disable iff (reset) abort |-> !word_valid);

  decide_on_header_word :
  assert property (@(posedge clk) disable iff (reset) decide |-> !abort);

  done_never_with_word :
  assert property (@(posedge clk) disable iff (reset) $onehot0(
      {payload_valid, done_pending || abort_done}
  ));

  one_done_source :
  assert property (@(posedge clk) disable iff (reset) !(done_pending && abort_done));

endmodule
