// =============================================================================
// pmt_coi_chain.sv : chain table of heads and continuations
// =============================================================================

module pmt_coi_chain
  import pmt_pkg::*;
  import pmt_coi_pkg::*;
(
    input  logic                             clk,
    input  logic                             reset,
    // Clear after reset
    input  logic                             clear_valid,
    input  map_address_t                     clear_address,
    // Entry read of a continuation, two stages ahead of its compare
    input  logic                             read_valid,
    input  beam_t                            read_beam,
    input  logic         [CHAIN_INDEX_W-1:0] read_index,
    // Record of the compare stage
    input  beam_t                            compare_beam,
    input  chain_t                           compare_chain,
    input  seq_t                             compare_peak,
    input  snr_t                             compare_snr,
    // Entry write of the record being judged
    input  logic                             write_valid,
    input  beam_t                            write_beam,
    input  chain_t                           write_chain,
    input  logic                             write_settled,
    input  snr_t                             write_snr,
    input  seq_t                             write_end,
    // Entry state for the record being judged
    output logic                             entry_error,
    output logic                             entry_available,
    output logic                             entry_suppresses,
    output snr_t                             entry_snr,
    // ECC reports and scrubbing
    input  logic                             scrub_tick,
    output logic                             read_corrected,
    output logic                             read_uncorrectable,
    output logic                             scrub_corrected,
    output logic                             scrub_uncorrectable
);

  localparam int TAG_W = $bits(chain_t) - CHAIN_INDEX_W;

  typedef struct packed {
    logic             valid;
    logic [TAG_W-1:0] tag;
    logic             settled;
    snr_t             snr;
    seq_t             end_seq;
  } entry_t;

  typedef struct packed {
    logic           valid;
    chain_address_t address;
    entry_t         entry;
  } write_t;

  function automatic chain_address_t entry_address(input beam_t beam,
                                                   input logic [CHAIN_INDEX_W-1:0] index);
    return {beam, index};
  endfunction

  function automatic logic within_span(input seq_t peak, input snr_t snr, input seq_t end_seq,
                                       input snr_t reference);
    return $signed(peak - end_seq) <= $signed(SEQ_W'(MAX_BOX_WIDTH)) && snr <= reference;
  endfunction

  // ---------------------------------------------------------------------------
  // Storage
  // ---------------------------------------------------------------------------
  write_t                      write_next;
  write_t                      write_port;
  logic   [$bits(entry_t)-1:0] ram_read_data;
  logic                        ram_uncorrectable;

  pmt_ecc_ram #(
      .DATA_W($bits(entry_t)),
      .DEPTH (CHAIN_DEPTH)
  ) u_ram (
      .clk                (clk),
      .reset              (reset),
      .write_enable       (write_port.valid),
      .write_address      (write_port.address),
      .write_data         (write_port.entry),
      .read_enable        (read_valid),
      .read_address       (entry_address(read_beam, read_index)),
      .read_data          (ram_read_data),
      .read_corrected     (read_corrected),
      .read_uncorrectable (ram_uncorrectable),
      .scrub_tick         (scrub_tick),
      .scrub_corrected    (scrub_corrected),
      .scrub_uncorrectable(scrub_uncorrectable)
  );

  assign read_uncorrectable = ram_uncorrectable;

  // ---------------------------------------------------------------------------
  // Writes, with the three that a read can miss kept for forwarding
  // ---------------------------------------------------------------------------
  write_t last_write;
  write_t older_write;

  always_comb begin
    write_next.valid = clear_valid || write_valid;
    write_next.address = clear_valid ? chain_address_t'(clear_address) :
        entry_address(write_beam, write_chain[CHAIN_INDEX_W-1:0]);
    write_next.entry = '{
        valid: !clear_valid,
        tag: write_chain[$bits(chain_t)-1:CHAIN_INDEX_W],
        settled: write_settled,
        snr: write_snr,
        end_seq: write_end
    };
    if (clear_valid) begin
      write_next.entry = '0;
    end
  end

  always_ff @(posedge clk) begin
    if (reset) begin
      write_port.valid  <= 1'b0;
      last_write.valid  <= 1'b0;
      older_write.valid <= 1'b0;
    end else begin
      write_port.valid  <= write_next.valid;
      last_write.valid  <= write_port.valid;
      older_write.valid <= last_write.valid;
    end
  end

  always_ff @(posedge clk) begin
    write_port.address  <= write_next.address;
    write_port.entry    <= write_next.entry;
    last_write.address  <= write_port.address;
    last_write.entry    <= write_port.entry;
    older_write.address <= last_write.address;
    older_write.entry   <= last_write.entry;
  end

  // ---------------------------------------------------------------------------
  // Entry of the compare stage
  // ---------------------------------------------------------------------------
  // The RAM word is registered one cycle after it leaves the decoder, so the
  // writes of the three records judged after the read was issued are merged
  // here, newest first. The record judged in this very cycle is handled by
  // the bypass below.
  entry_t         stored_entry;
  logic           stored_bad;
  entry_t         merged_entry;
  logic           merged_bad;
  chain_address_t compare_address;

  always_ff @(posedge clk) begin
    stored_entry <= entry_t'(ram_read_data);
    stored_bad   <= ram_uncorrectable;
  end

  assign compare_address = entry_address(compare_beam, compare_chain[CHAIN_INDEX_W-1:0]);

  always_comb begin
    if (write_port.valid && write_port.address == compare_address) begin
      merged_entry = write_port.entry;
      merged_bad   = 1'b0;
    end else if (last_write.valid && last_write.address == compare_address) begin
      merged_entry = last_write.entry;
      merged_bad   = 1'b0;
    end else if (older_write.valid && older_write.address == compare_address) begin
      merged_entry = older_write.entry;
      merged_bad   = 1'b0;
    end else begin
      merged_entry = stored_entry;
      merged_bad   = stored_bad;
    end
  end

  logic stored_error_q;
  logic stored_available_q;
  logic stored_suppresses_q;
  snr_t stored_snr_q;

  always_ff @(posedge clk) begin
    stored_error_q <= merged_bad;
    stored_available_q <= !merged_bad && merged_entry.valid &&
        merged_entry.tag == compare_chain[$bits(
        chain_t
    )-1:CHAIN_INDEX_W];
    stored_snr_q <= merged_entry.snr;
    stored_suppresses_q <= merged_entry.settled && within_span(
        compare_peak, compare_snr, merged_entry.end_seq, merged_entry.snr
    );
  end

  // ---------------------------------------------------------------------------
  // Bypass of the record judged one cycle ahead
  // ---------------------------------------------------------------------------
  logic bypass_q;
  logic bypass_available_q;
  logic bypass_suppresses_q;
  snr_t bypass_snr_q;

  always_ff @(posedge clk) begin
    if (reset) begin
      bypass_q <= 1'b0;
    end else begin
      bypass_q <= write_valid && write_next.address == compare_address;
    end
  end

  always_ff @(posedge clk) begin
    bypass_available_q <= write_chain[$bits(
        chain_t
    )-1:CHAIN_INDEX_W] == compare_chain[$bits(
        chain_t
    )-1:CHAIN_INDEX_W];
    bypass_snr_q <= write_snr;
    bypass_suppresses_q <= write_settled && within_span(
        compare_peak, compare_snr, write_end, write_snr
    );
  end

  assign entry_error      = !bypass_q && stored_error_q;
  assign entry_available  = bypass_q ? bypass_available_q : stored_available_q;
  assign entry_suppresses = bypass_q ? bypass_suppresses_q : stored_suppresses_q;
  assign entry_snr        = bypass_q ? bypass_snr_q : stored_snr_q;

endmodule
