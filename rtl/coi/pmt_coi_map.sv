// =============================================================================
// pmt_coi_map.sv : coincidence event map in SECDED RAM
// =============================================================================

module pmt_coi_map
  import pmt_pkg::*;
#(
    parameter  int MAP_WORDS  = 2048,
    localparam int ADDRESS_W  = $clog2(MAP_WORDS),
    localparam int MAP_WORD_W = 2 + BLOCK_W + NUM_BEAMS
) (
    input  logic                   clk,
    input  logic                   reset,
    // Clear after reset
    input  logic                   clear_valid,
    input  logic   [ADDRESS_W-1:0] clear_address,
    // Event marks, never stalled
    input  logic                   mark_valid,
    input  logic   [ADDRESS_W-1:0] mark_address,
    input  beam_t                  mark_beam,
    input  block_t                 mark_block,
    output logic                   mark_damaged,
    output logic   [ADDRESS_W-1:0] damaged_address,
    output beam_t                  damaged_beam,
    output logic   [         15:0] damaged_block,
    // Lookups for records, served in cycles without a mark
    input  logic                   lookup_valid,
    input  logic   [ADDRESS_W-1:0] lookup_address,
    output logic                   lookup_grant,
    output logic                   result_valid,
    output logic                   result_uncorrectable,
    output logic                   result_used,
    output logic                   result_damaged,
    output block_t                 result_block,
    output logic   [NUM_BEAMS-1:0] result_beams,
    // ECC reports and scrubbing
    input  logic                   scrub_tick,
    output logic                   ecc_corrected,
    output logic                   ecc_uncorrectable
);

  typedef struct packed {
    logic                 used;
    logic                 damaged;
    block_t               block;
    logic [NUM_BEAMS-1:0] beams;
  } map_word_t;

  typedef struct packed {
    logic                 valid;
    logic                 is_mark;
    logic [ADDRESS_W-1:0] address;
    beam_t                beam;
    block_t               block;
  } request_t;

  typedef struct packed {
    logic                 valid;
    logic [ADDRESS_W-1:0] address;
    map_word_t            word;
  } write_t;

  // ---------------------------------------------------------------------------
  // Read request, marks first
  // ---------------------------------------------------------------------------
  request_t  request;
  request_t  stage1;
  request_t  stage2;
  map_word_t stage2_word;
  logic      stage2_uncorrectable;

  assign lookup_grant = lookup_valid && !mark_valid && !clear_valid;

  always_comb begin
    request.valid   = mark_valid || lookup_grant;
    request.is_mark = mark_valid;
    request.address = mark_valid ? mark_address : lookup_address;
    request.beam    = mark_beam;
    request.block   = mark_block;
  end

  // ---------------------------------------------------------------------------
  // Storage
  // ---------------------------------------------------------------------------
  write_t                  write_next;
  write_t                  write_port;
  logic   [MAP_WORD_W-1:0] ram_read_data;
  logic                    read_corrected;
  logic                    read_uncorrectable;
  logic                    scrub_corrected;
  logic                    scrub_uncorrectable;

  pmt_ecc_ram #(
      .DATA_W(MAP_WORD_W),
      .DEPTH (MAP_WORDS)
  ) u_ram (
      .clk                (clk),
      .reset              (reset),
      .write_enable       (write_port.valid),
      .write_address      (write_port.address),
      .write_data         (write_port.word),
      .read_enable        (request.valid),
      .read_address       (request.address),
      .read_data          (ram_read_data),
      .read_corrected     (read_corrected),
      .read_uncorrectable (read_uncorrectable),
      .scrub_tick         (scrub_tick),
      .scrub_corrected    (scrub_corrected),
      .scrub_uncorrectable(scrub_uncorrectable)
  );

  always_ff @(posedge clk) begin
    if (reset) begin
      ecc_corrected     <= 1'b0;
      ecc_uncorrectable <= 1'b0;
    end else begin
      ecc_corrected     <= read_corrected || scrub_corrected;
      ecc_uncorrectable <= read_uncorrectable || scrub_uncorrectable;
    end
  end

  // ---------------------------------------------------------------------------
  // Pipeline registers
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (reset) begin
      stage1.valid <= 1'b0;
      stage2.valid <= 1'b0;
    end else begin
      stage1.valid <= request.valid;
      stage2.valid <= stage1.valid;
    end
  end

  always_ff @(posedge clk) begin
    stage1.is_mark       <= request.is_mark;
    stage1.address       <= request.address;
    stage1.beam          <= request.beam;
    stage1.block         <= request.block;
    stage2.is_mark       <= stage1.is_mark;
    stage2.address       <= stage1.address;
    stage2.beam          <= stage1.beam;
    stage2.block         <= stage1.block;
    stage2_word          <= map_word_t'(ram_read_data);
    stage2_uncorrectable <= read_uncorrectable;
  end

  // ---------------------------------------------------------------------------
  // Forwarding of the three writes the read missed
  // ---------------------------------------------------------------------------
  // The write port is registered, the RAM returns the old word when read and
  // written in one cycle, and a word is merged two cycles after its read. The
  // merges of the three previous cycles are therefore taken from the write
  // port and the two registers behind it, newest first.
  write_t    last_write;
  write_t    older_write;
  map_word_t base_word;
  logic      base_bad;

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
    write_port.word     <= write_next.word;
    last_write.address  <= write_port.address;
    last_write.word     <= write_port.word;
    older_write.address <= last_write.address;
    older_write.word    <= last_write.word;
  end

  always_comb begin
    if (write_port.valid && write_port.address == stage2.address) begin
      base_word = write_port.word;
      base_bad  = 1'b0;
    end else if (last_write.valid && last_write.address == stage2.address) begin
      base_word = last_write.word;
      base_bad  = 1'b0;
    end else if (older_write.valid && older_write.address == stage2.address) begin
      base_word = older_write.word;
      base_bad  = 1'b0;
    end else begin
      base_word = stage2_word;
      base_bad  = stage2_uncorrectable;
    end
  end

  // ---------------------------------------------------------------------------
  // Mark merge
  // ---------------------------------------------------------------------------
  logic      mark_here;
  logic      mark_newer;
  logic      mark_write;
  map_word_t merged_word;
  block_t    block_difference;

  assign block_difference = stage2.block - base_word.block;
  assign mark_here        = stage2.valid && stage2.is_mark;
  assign mark_newer       = block_difference != '0 && !block_difference[BLOCK_W-1];

  always_comb begin
    merged_word = base_word;
    mark_write = 1'b1;
    merged_word.used = 1'b1;
    if (base_bad) begin
      merged_word.damaged = 1'b1;
      merged_word.block   = stage2.block;
      merged_word.beams   = '0;
    end else if (!base_word.used || mark_newer) begin
      merged_word.damaged = 1'b0;
      merged_word.block   = stage2.block;
      merged_word.beams   = '0;
    end else if (base_word.block != stage2.block) begin
      mark_write = 1'b0;
    end
    merged_word.beams[stage2.beam] = 1'b1;
  end

  always_comb begin
    write_next.valid   = clear_valid || (mark_here && mark_write);
    write_next.address = clear_valid ? clear_address : stage2.address;
    write_next.word    = clear_valid ? map_word_t'('0) : merged_word;
  end

  assign mark_damaged    = mark_here && base_bad;
  assign damaged_address = stage2.address;
  assign damaged_beam    = stage2.beam;
  assign damaged_block = stage2.block[15:0];

  // ---------------------------------------------------------------------------
  // Lookup result
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (reset) begin
      result_valid <= 1'b0;
    end else begin
      result_valid <= stage2.valid && !stage2.is_mark;
    end
  end

  always_ff @(posedge clk) begin
    result_uncorrectable <= base_bad;
    result_used          <= base_word.used;
    result_damaged       <= base_word.damaged;
    result_block         <= base_word.block;
    result_beams         <= base_word.beams;
  end

endmodule
