// =============================================================================
// pmt_nrm_fetch.sv : pool word reads and the word consumer
// =============================================================================

module pmt_nrm_fetch
  import pmt_pkg::*;
#(
    localparam int WORDS  = NUM_CHANNELS / 8,
    localparam int WORD_W = $clog2(WORDS)
) (
    input logic                         clk,
    input logic                         reset,
    input logic                         start,
    input logic                         active,
    input logic                         has_buffer,
    input logic    [CHANNEL_BLOCKS-1:0] present,
    input buffer_t                      buffer,

    pmt_slot_if.sink slot,

    // Words, each held for four pairs
    output logic              word_loaded,
    output logic [       1:0] phase,
    output logic [      63:0] word_data,
    output logic              word_present,
    output logic              word_error,
    output logic              word_last,
    output logic [WORD_W-1:0] word_index,
    output logic              done,

    output logic response_corrected,
    output logic response_uncorrectable
);

  localparam int WORDS_PER_BLOCK = CHANNELS_PER_PACKET / 8;
  localparam int FETCH_DEPTH = 8;
  localparam logic [WORD_W-1:0] LAST_WORD = WORD_W'(unsigned'(WORDS - 1));

  // ---------------------------------------------------------------------------
  // Pool reads
  // ---------------------------------------------------------------------------
  // Every word gets a descriptor, and only words of present blocks are read.
  // Descriptors bound the reads in flight, so the response FIFO never fills.
  logic           [WORD_W:0] issue_word;
  logic                      issue;
  logic                      issue_present;
  channel_block_t            issue_block;
  logic                      descriptor_room;
  logic                      descriptor_valid;
  logic           [     1:0] descriptor;
  logic                      descriptor_present;
  logic                      descriptor_last;
  logic                      response_valid;
  logic           [    64:0] response;
  logic                      response_fault;
  logic                      pop;

  assign issue_block = CHANNEL_BLOCK_W'(issue_word >> $clog2(WORDS_PER_BLOCK));
  assign issue_present = has_buffer && present[issue_block];
  assign issue = active && !issue_word[WORD_W] && descriptor_room;

  always_ff @(posedge clk) begin
    if (reset) begin
      issue_word <= '0;
    end else if (start) begin
      issue_word <= '0;
    end else if (issue) begin
      issue_word <= issue_word + 1'b1;
    end
  end

  // Reads leave from flops, one cycle after the descriptor is pushed
  always_ff @(posedge clk) begin
    if (reset) begin
      slot.read_valid <= 1'b0;
    end else begin
      slot.read_valid <= issue && issue_present;
    end
    slot.read_buffer <= buffer;
    slot.read_word   <= issue_word[WORD_W-1:0];
  end

  pmt_sync_fifo #(
      .WIDTH(2),
      .DEPTH(FETCH_DEPTH)
  ) u_descriptor_fifo (
      .clk      (clk),
      .reset    (reset),
      .in_valid (issue),
      .in_ready (descriptor_room),
      .in_data  ({issue_present, issue_word[WORD_W-1:0] == LAST_WORD}),
      .out_valid(descriptor_valid),
      .out_ready(pop),
      .out_data (descriptor),
      // Room is read from in_ready
      /* verilator lint_off PINCONNECTEMPTY */
      .count    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  assign {descriptor_present, descriptor_last} = descriptor;

  // A word that fails its check here is taken as a pool read error
  pmt_ecc_fifo #(
      .WIDTH(65),
      .DEPTH(FETCH_DEPTH)
  ) u_response_fifo (
      .clk          (clk),
      .reset        (reset),
      .in_valid     (slot.read_data_valid),
      // Reads are issued only with a descriptor slot free, so a response
      // always finds room (checked by response_never_dropped)
      /* verilator lint_off PINCONNECTEMPTY */
      .in_ready     (),
      /* verilator lint_on PINCONNECTEMPTY */
      .in_data      ({slot.read_error, slot.read_data}),
      .out_valid    (response_valid),
      .out_ready    (pop && descriptor_present),
      .out_data     (response),
      .out_error    (response_fault),
      // Occupancy follows the descriptor FIFO
      /* verilator lint_off PINCONNECTEMPTY */
      .count        (),
      /* verilator lint_on PINCONNECTEMPTY */
      .corrected    (response_corrected),
      .uncorrectable(response_uncorrectable)
  );

  // ---------------------------------------------------------------------------
  // Word consumer, one channel pair per cycle
  // ---------------------------------------------------------------------------
  logic [WORD_W-1:0] consume_word;

  assign pop = descriptor_valid && (!descriptor_present || response_valid) &&
               (!word_loaded || phase == 2'd3);
  assign done = word_loaded && word_last && phase == 2'd3;

  always_ff @(posedge clk) begin
    if (reset) begin
      word_loaded  <= 1'b0;
      phase        <= '0;
      consume_word <= '0;
    end else begin
      if (pop) begin
        word_loaded  <= 1'b1;
        phase        <= '0;
        consume_word <= descriptor_last ? '0 : consume_word + 1'b1;
      end else if (word_loaded) begin
        phase       <= phase + 1'b1;
        word_loaded <= phase != 2'd3;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (pop) begin
      word_data    <= descriptor_present ? response[63:0] : '0;
      word_present <= descriptor_present;
      word_error   <= descriptor_present && (response[64] || response_fault);
      word_last    <= descriptor_last;
      word_index   <= consume_word;
    end
  end

  // Buffer return once its last read has been answered
  always_ff @(posedge clk) begin
    if (reset) begin
      slot.free_valid <= 1'b0;
    end else begin
      slot.free_valid <= pop && descriptor_last && has_buffer;
    end
  end

  always_ff @(posedge clk) begin
    slot.free_buffer <= buffer;
  end

endmodule
