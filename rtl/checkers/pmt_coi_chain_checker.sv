// =============================================================================
// pmt_coi_chain_checker.sv : chain entries seen through forwarding and bypass
// =============================================================================

module pmt_coi_chain_checker
  import pmt_pkg::*;
  import pmt_coi_pkg::*;
#(
    parameter  int ENTRY_W = 60,
    localparam int TAG_W   = $bits(chain_t) - CHAIN_INDEX_W
) (
    input logic                         clk,
    input logic                         reset,
    input logic                         read_valid,
    input logic                         write_valid,
    input chain_address_t               write_address,
    input logic           [ENTRY_W-1:0] write_entry,
    input chain_address_t               compare_address,
    input logic           [  TAG_W-1:0] compare_tag,
    input seq_t                         compare_peak,
    input snr_t                         compare_snr,
    input logic                         entry_error,
    input logic                         entry_available,
    input logic                         entry_suppresses,
    input snr_t                         entry_snr
);

  // Entry layout: valid, tag, settled, snr, end_seq from the top bit down
  localparam int END_LSB = 0;
  localparam int SNR_LSB = SEQ_W;
  localparam int SETTLED_BIT = SEQ_W + SNR_W;
  localparam int TAG_LSB = SETTLED_BIT + 1;
  localparam int VALID_BIT = TAG_LSB + TAG_W;

  // ---------------------------------------------------------------------------
  // Shadow of the table, written from the RAM's own write port
  // ---------------------------------------------------------------------------
  logic           [    ENTRY_W-1:0] shadow         [CHAIN_DEPTH];
  logic           [CHAIN_DEPTH-1:0] shadow_known;
  chain_address_t                   judged_address;
  logic           [      TAG_W-1:0] judged_tag;
  seq_t                             judged_peak;
  snr_t                             judged_snr;
  logic           [    ENTRY_W-1:0] expected_entry;
  logic                             expected_known;

  // The judged record read its entry three cycles earlier
  logic           [            2:0] read_stages;

  always_ff @(posedge clk) begin
    if (reset) begin
      read_stages <= '0;
    end else begin
      read_stages <= {read_stages[1:0], read_valid};
    end
  end

  always_ff @(posedge clk) begin
    if (reset) begin
      shadow_known <= '0;
    end else if (write_valid) begin
      shadow[write_address]       <= write_entry;
      shadow_known[write_address] <= 1'b1;
    end
    judged_address <= compare_address;
    judged_tag     <= compare_tag;
    judged_peak    <= compare_peak;
    judged_snr     <= compare_snr;
  end

  // The write still on the port in the judge cycle is part of what the
  // judged record must see
  always_comb begin
    expected_known = shadow_known[judged_address];
    expected_entry = shadow[judged_address];
    if (write_valid && write_address == judged_address) begin
      expected_known = 1'b1;
      expected_entry = write_entry;
    end
  end

  // ---------------------------------------------------------------------------
  // What the judge stage gets
  // ---------------------------------------------------------------------------
  logic expected_available;
  logic expected_suppresses;

  assign expected_available = expected_entry[VALID_BIT] &&
      expected_entry[VALID_BIT-1:TAG_LSB] == judged_tag;
  assign expected_suppresses = expected_entry[SETTLED_BIT] && $signed(
      judged_peak - expected_entry[SNR_LSB-1:END_LSB]
  ) <= $signed(
      SEQ_W'(MAX_BOX_WIDTH)
  ) && judged_snr <= $signed(
      expected_entry[SETTLED_BIT-1:SNR_LSB]
  );

  entry_as_written :
  assert property (@(posedge clk) disable iff (reset)
                   read_stages[2] && expected_known && !entry_error |->
                   entry_available == expected_available &&
                   entry_suppresses == expected_suppresses &&
                   entry_snr == $signed(
      expected_entry[SETTLED_BIT-1:SNR_LSB]
  ));

endmodule
