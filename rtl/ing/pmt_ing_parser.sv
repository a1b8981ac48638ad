// =============================================================================
// pmt_ing_parser.sv : frame tracking, header capture and payload realignment
// =============================================================================

module pmt_ing_parser
  import pmt_pkg::*;
(
    input logic                           clk,
    input logic                           reset,
    input cfg_network_t                   cfg_network,
    input binding_t                       bindings     [BINDING_ENTRIES],
    input logic                           in_valid,
    input logic         [MAC_DATA_W+10:0] in_word,
    input logic                           fifo_in_reset,

    pmt_pkt_if.source pkt,

    output logic              outcome_valid,
    output ing_event_t        outcome,
    output logic              outcome_cut,
    output logic       [15:0] outcome_length,
    output beam_t             outcome_beam,
    output logic       [ 3:0] outcome_entry,
    output logic       [11:0] outcome_vid,
    output logic       [15:0] outcome_source
);

  localparam int HEADER_WORDS = 8;
  localparam int OUTPUT_DELAY = 5;
  localparam int WORD_COUNT_W = 13;
  localparam logic [WORD_COUNT_W-1:0] TAG_WORD = 1;
  localparam logic [WORD_COUNT_W-1:0] HEADER_LAST = 7;
  localparam logic [WORD_COUNT_W-1:0] PAYLOAD_FIRST = 8;
  localparam logic [WORD_COUNT_W-1:0] PAYLOAD_LAST = 39;
  localparam logic [7:0] KEEP_FULL = 8'hFF;
  localparam logic [7:0] KEEP_LAST_UNTAGGED = 8'h03;
  localparam logic [7:0] KEEP_LAST_TAGGED = 8'h3F;

  // ---------------------------------------------------------------------------
  // Input stage
  // ---------------------------------------------------------------------------
  logic                  word_valid;
  logic [MAC_DATA_W-1:0] word_data;
  logic [           7:0] word_keep;
  logic                  word_last;
  logic                  word_user;
  logic                  word_start;
  logic                  abort;

  always_ff @(posedge clk) begin
    if (reset) begin
      word_valid <= 1'b0;
      abort      <= 1'b0;
    end else begin
      word_valid <= in_valid;
      abort      <= fifo_in_reset;
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      {word_start, word_user, word_last, word_keep, word_data} <= in_word;
    end
  end

  // ---------------------------------------------------------------------------
  // Frame position
  // ---------------------------------------------------------------------------
  logic                    in_frame;
  logic                    discarding;
  logic                    done_sent;
  logic                    vlan_tagged;
  logic                    partial_seen;
  logic                    count_over;
  logic [WORD_COUNT_W-1:0] word_count;

  logic                    frame_word;
  logic                    discard_word;
  logic [WORD_COUNT_W-1:0] index;
  logic                    frame_partial;
  logic                    frame_over;
  logic                    frame_done_sent;
  logic [             7:0] last_keep;
  logic                    length_ok;
  logic                    tag_seen;

  assign frame_word = word_valid && (word_start || in_frame);
  assign discard_word = word_valid && !word_start && !in_frame;
  assign index = word_start ? '0 : word_count;
  assign frame_partial = !word_start && partial_seen;
  assign frame_over = !word_start && count_over;
  assign frame_done_sent = !word_start && done_sent;
  assign last_keep = vlan_tagged ? KEEP_LAST_TAGGED : KEEP_LAST_UNTAGGED;
  assign length_ok = (index == PAYLOAD_LAST) && (word_keep == last_keep) && !frame_partial;
  assign tag_seen = (word_data[39:32] == 8'h81) && (word_data[47:40] == 8'h00);

  always_ff @(posedge clk) begin
    if (reset) begin
      in_frame     <= 1'b0;
      discarding   <= 1'b0;
      done_sent    <= 1'b0;
      vlan_tagged  <= 1'b0;
      partial_seen <= 1'b0;
      count_over   <= 1'b0;
      word_count   <= '0;
    end else if (abort) begin
      in_frame   <= 1'b0;
      discarding <= 1'b0;
    end else if (frame_word) begin
      in_frame     <= !word_last;
      discarding   <= 1'b0;
      word_count   <= (&index) ? index : index + 1'b1;
      count_over   <= frame_over || (&index);
      partial_seen <= frame_partial || (!word_last && word_keep != KEEP_FULL);
      done_sent    <= frame_done_sent || word_last || (index == PAYLOAD_LAST);
      if (index == TAG_WORD) begin
        vlan_tagged <= tag_seen;
      end else if (word_start) begin
        vlan_tagged <= 1'b0;
      end
    end else if (discard_word) begin
      discarding <= !word_last;
    end
  end

  // ---------------------------------------------------------------------------
  // Header capture
  // ---------------------------------------------------------------------------
  logic [MAC_DATA_W-1:0] header [HEADER_WORDS];
  logic                  decide;

  always_ff @(posedge clk) begin
    if (frame_word && index <= HEADER_LAST) begin
      header[index[2:0]] <= word_data;
    end
  end

  always_ff @(posedge clk) begin
    if (reset) begin
      decide <= 1'b0;
    end else begin
      decide <= frame_word && !abort && !word_last && (index == HEADER_LAST);
    end
  end

  logic                  admit;
  ing_event_t            header_reason;
  beam_t                 header_beam;
  channel_block_t        header_block;
  logic           [31:0] header_seq;
  logic           [ 3:0] header_entry;
  logic           [11:0] header_vid;
  logic           [15:0] header_source;

  pmt_ing_header u_header (
      .clk        (clk),
      .reset      (reset),
      .cfg_network(cfg_network),
      .bindings   (bindings),
      .decide     (decide),
      .header     (header),
      .vlan_tagged(vlan_tagged),
      .admit      (admit),
      .reason     (header_reason),
      .beam       (header_beam),
      .block      (header_block),
      .seq        (header_seq),
      .entry      (header_entry),
      .vid        (header_vid),
      .source     (header_source)
  );

  // ---------------------------------------------------------------------------
  // Payload realignment
  // ---------------------------------------------------------------------------
  logic [          47:0] previous_upper;
  logic                  payload_valid;
  logic [MAC_DATA_W-1:0] payload;

  always_ff @(posedge clk) begin
    if (word_valid) begin
      previous_upper <= word_data[63:16];
    end
  end

  assign payload_valid = frame_word && !abort && index >= PAYLOAD_FIRST && index <= PAYLOAD_LAST;
  assign payload = vlan_tagged ? {word_data[47:0], previous_upper[47:32]} :
                                {word_data[15:0], previous_upper};

  // ---------------------------------------------------------------------------
  // End of packet
  // ---------------------------------------------------------------------------
  // done leaves one cycle after the word that ends the packet, so it never
  // shares a cycle with a payload word.
  logic done_pending;
  logic done_pending_good;
  logic abort_done;

  always_ff @(posedge clk) begin
    if (reset) begin
      done_pending      <= 1'b0;
      done_pending_good <= 1'b0;
    end else begin
      done_pending <= frame_word && !abort && !frame_done_sent &&
                      (word_last || index == PAYLOAD_LAST);
      done_pending_good <= word_last && !word_user && length_ok;
    end
  end

  assign abort_done = abort && in_frame && !done_sent;

  // ---------------------------------------------------------------------------
  // Frame outcome
  // ---------------------------------------------------------------------------
  logic [16:0] length_sum;
  logic [ 3:0] keep_bytes;

  always_comb begin
    keep_bytes = '0;
    for (int i = 0; i < 8; i++) begin
      keep_bytes = keep_bytes + 4'(word_keep[i]);
    end
  end

  assign length_sum = {1'b0, index, 3'b000} + 17'(keep_bytes);

  always_ff @(posedge clk) begin
    if (reset) begin
      outcome_valid <= 1'b0;
    end else begin
      outcome_valid <= (abort && in_frame) || (frame_word && word_last) ||
                       (!abort && discard_word && !discarding);
    end
  end

  always_ff @(posedge clk) begin
    outcome_cut    <= abort;
    outcome_length <= (frame_over || length_sum[16]) ? 16'hFFFF : length_sum[15:0];
    outcome_beam   <= header_beam;
    outcome_entry  <= header_entry;
    outcome_vid    <= header_vid;
    outcome_source <= header_source;
    if (abort || !frame_word) begin
      outcome <= ING_TRUNCATED;
    end else if (word_user) begin
      outcome <= ING_FCS;
    end else if (!length_ok) begin
      outcome <= ING_LENGTH;
    end else begin
      outcome <= header_reason;
    end
  end

  // ---------------------------------------------------------------------------
  // Packet output
  // ---------------------------------------------------------------------------
  // Payload and done are delayed past the admission decision; a packet whose
  // header failed never opens, so its words and done are not shown.
  logic                  delay_valid [OUTPUT_DELAY];
  logic                  delay_done  [OUTPUT_DELAY];
  logic                  delay_good  [OUTPUT_DELAY];
  logic [MAC_DATA_W-1:0] delay_word  [OUTPUT_DELAY];
  logic                  packet_open;
  logic                  show;

  assign show = packet_open || admit;

  always_ff @(posedge clk) begin
    if (reset) begin
      for (int i = 0; i < OUTPUT_DELAY; i++) begin
        delay_valid[i] <= 1'b0;
        delay_done[i]  <= 1'b0;
        delay_good[i]  <= 1'b0;
      end
      packet_open <= 1'b0;
    end else begin
      delay_valid[0] <= payload_valid;
      delay_done[0]  <= done_pending || abort_done;
      delay_good[0]  <= done_pending && done_pending_good;
      for (int i = 1; i < OUTPUT_DELAY - 1; i++) begin
        delay_valid[i] <= delay_valid[i-1];
        delay_done[i]  <= delay_done[i-1];
        delay_good[i]  <= delay_good[i-1];
      end
      delay_valid[OUTPUT_DELAY-1] <= delay_valid[OUTPUT_DELAY-2] && show;
      delay_done[OUTPUT_DELAY-1] <= delay_done[OUTPUT_DELAY-2] && show;
      delay_good[OUTPUT_DELAY-1] <= delay_good[OUTPUT_DELAY-2] && show;
      packet_open <= show && !delay_done[OUTPUT_DELAY-2];
    end
  end

  always_ff @(posedge clk) begin
    delay_word[0] <= payload;
    for (int i = 1; i < OUTPUT_DELAY; i++) begin
      delay_word[i] <= delay_word[i-1];
    end
  end

  assign pkt.start         = admit;
  assign pkt.beam          = header_beam;
  assign pkt.channel_block = header_block;
  assign pkt.seq           = header_seq;
  assign pkt.word_valid    = delay_valid[OUTPUT_DELAY-1];
  assign pkt.word          = delay_word[OUTPUT_DELAY-1];
  assign pkt.done          = delay_done[OUTPUT_DELAY-1];
  assign pkt.good          = delay_good[OUTPUT_DELAY-1];

endmodule
