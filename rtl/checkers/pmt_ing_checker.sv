// =============================================================================
// pmt_ing_checker.sv : stream, reset and packet rules of ingest
// =============================================================================

module pmt_ing_checker (
    input logic        mac_clk,
    input logic        mac_reset,
    input logic        tvalid,
    input logic        tready,
    input logic [63:0] tdata,
    input logic        tlast,
    input logic        write_in_reset,
    input logic        clk,
    input logic        reset,
    input logic        start,
    input logic        word_valid,
    input logic        done,
    input logic        good,
    input logic        count_valid,
    input logic [ 7:0] count_counter,
    input logic        move,
    input logic        move_pending
);

  // ---------------------------------------------------------------------------
  // MAC stream
  // ---------------------------------------------------------------------------
  ready_low_in_mac_reset :
  assert property (@(posedge mac_clk) mac_reset |-> !tready);

  ready_low_in_handshake :
  assert property (@(posedge mac_clk) write_in_reset |-> !tready);

  // The MAC must hold an offered beat; checked here so a stimulus slip shows
  beat_held :
  assert property (@(posedge mac_clk) disable iff (mac_reset)
                   tvalid && !tready |=> tvalid && $stable(
      tdata
  ) && $stable(
      tlast
  ));

  // ---------------------------------------------------------------------------
  // Packet interface
  // ---------------------------------------------------------------------------
  logic       open;
  logic [5:0] words;

  always_ff @(posedge clk) begin
    if (reset) begin
      open  <= 1'b0;
      words <= '0;
    end else if (start) begin
      open  <= 1'b1;
      words <= '0;
    end else if (done) begin
      open <= 1'b0;
    end else if (word_valid) begin
      words <= words + 1'b1;
    end
  end

  one_event_per_cycle :
  assert property (@(posedge clk) disable iff (reset) $onehot0({start, word_valid, done}));

  start_outside_packet :
  assert property (@(posedge clk) disable iff (reset) start |-> !open);

  words_inside_packet :
  assert property (@(posedge clk) disable iff (reset) word_valid |-> open);

  done_inside_packet :
  assert property (@(posedge clk) disable iff (reset) done |-> open);

  at_most_32_words :
  assert property (@(posedge clk) disable iff (reset) word_valid |-> words < 6'd32);

  good_has_32_words :
  assert property (@(posedge clk) disable iff (reset) done && good |-> words == 6'd32);

  good_only_with_done :
  assert property (@(posedge clk) disable iff (reset) good |-> done);

  // ---------------------------------------------------------------------------
  // Counters
  // ---------------------------------------------------------------------------
  counter_in_range :
  assert property (@(posedge clk) disable iff (reset) count_valid |-> count_counter <= 8'd14);

  move_not_overwritten :
  assert property (@(posedge clk) disable iff (reset) move |-> !move_pending);

endmodule
