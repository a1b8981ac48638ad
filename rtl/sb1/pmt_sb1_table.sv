// =============================================================================
// pmt_sb1_table.sv : FDMT plan table, two banks, loader checks
// =============================================================================

module pmt_sb1_table (
    input logic clk,
    input logic reset,

    pmt_table_if.holder plan_table,

    // Bank use by tokens inside the unit
    input logic [1:0] in_use,
    input logic       accept_valid,
    input logic       accept_bank,
    input logic       blocked,

    // Reset sweep
    input logic                             init_write,
    input logic [pmt_sb_pkg::PLAN_ADDR_W:0] init_address,

    // Header lookups
    output logic                              bank_valid    [2],
    output logic                        [7:0] tile_history  [2][    pmt_sb_pkg::TILES],
    output pmt_sb_pkg::subband_header_t       subband_header[2][pmt_pkg::NUM_SUBBANDS],

    // Entry reads of the compute engine
    input  logic                                                  entry_read,
    input  logic                                                  entry_bank,
    input  logic                    [pmt_sb_pkg::PLAN_ADDR_W-1:0] entry_address,
    output pmt_sb_pkg::plan_entry_t                               entry_data,
    output logic                                                  entry_uncorrectable,
    output logic                                                  entry_corrected,

    // Events
    output logic        reject_pulse,
    output logic [31:0] reject_info,
    output logic        load_error_pulse,
    output logic [31:0] load_error_info,

    output logic        repair_pulse,
    output logic [31:0] repair_info,

    input  logic scrub_tick,
    output logic scrub_corrected,
    output logic scrub_uncorrectable
);
  import pmt_pkg::*;
  import pmt_sb_pkg::*;

  localparam int RAM_DEPTH = 2 * PLAN_DEPTH;
  localparam int RAM_ADDR_W = $clog2(RAM_DEPTH);

  // ---------------------------------------------------------------------------
  // Write decode
  // ---------------------------------------------------------------------------
  logic               write_valid;
  logic               bank;
  logic        [15:0] address;
  logic        [31:0] data;
  logic               rejected;
  logic               is_start;
  logic               is_seal;
  logic               is_tile;
  logic               is_subband;
  logic               is_entry;
  plan_entry_t        entry_word;
  logic        [ 2:0] word_levels;
  logic        [15:0] word_first;

  assign write_valid = plan_table.write_valid;
  assign bank = plan_table.write_bank;
  assign address = plan_table.write_address;
  assign data = plan_table.write_data;
  assign entry_word = plan_entry_t'(data);
  assign word_levels = data[18:16];
  assign word_first = data[15:0];

  assign rejected   = write_valid && ((bank == plan_table.active_bank) || in_use[bank] || blocked
                                      || (accept_valid && accept_bank == bank));
  assign is_start = address == TABLE_START;
  assign is_seal = address == TABLE_SEAL;
  assign is_tile = address < 16'(TILES);
  assign is_subband = address >= PLAN_SUBBAND_BASE && address < PLAN_SUBBAND_BASE + 16'(NUM_SUBBANDS);
  assign is_entry = address >= PLAN_ENTRY_BASE && address < 16'(PLAN_DEPTH);

  // ---------------------------------------------------------------------------
  // Load state per bank
  // ---------------------------------------------------------------------------
  logic                    loading         [2];
  logic                    load_failed     [2];
  logic [            31:0] cost            [2];
  logic [             9:0] level_rows      [2];
  logic [             8:0] level_entries   [2];
  logic [       TILES-1:0] tiles_written   [2];
  logic [NUM_SUBBANDS-1:0] subbands_written[2];

  logic                    word_error;
  logic [            31:0] word_cost;
  logic [             9:0] next_rows;
  logic [             8:0] next_entries;

  always_comb begin
    word_error   = 1'b0;
    word_cost    = '0;
    next_rows    = level_rows[bank] + 10'(entry_word.rows);
    next_entries = level_entries[bank] + 9'd1;
    if (is_tile) begin
      word_error = data[7:0] > 8'(MAX_TILE_HISTORY);
    end else if (is_subband) begin
      word_error = (word_levels == 3'd0) || (word_levels > 3'(MAX_LEVELS))
                   || (word_first < PLAN_ENTRY_BASE) || (word_first >= 16'(PLAN_DEPTH));
      word_cost = 32'(LEVEL_GAP) * 32'(word_levels) + 32'(SUBBAND_GAP);
    end else if (is_entry) begin
      word_error = (entry_word.rows < 4'd2) || (next_rows > 10'(LEVEL_ROWS))
                   || (next_entries > 9'(LEVEL_ENTRIES));
      word_cost = 32'(entry_word.rows);
    end else begin
      word_error = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (reset) begin
      for (int b = 0; b < 2; b++) begin
        loading[b]          <= 1'b0;
        load_failed[b]      <= 1'b0;
        bank_valid[b]       <= 1'b0;
        cost[b]             <= '0;
        level_rows[b]       <= '0;
        level_entries[b]    <= '0;
        tiles_written[b]    <= '0;
        subbands_written[b] <= '0;
      end
      plan_table.load_error <= 1'b0;
      plan_table.plan_cost  <= '0;
      reject_pulse          <= 1'b0;
      reject_info           <= '0;
      load_error_pulse      <= 1'b0;
      load_error_info       <= '0;
    end else begin
      reject_pulse     <= 1'b0;
      load_error_pulse <= 1'b0;
      if (rejected) begin
        plan_table.load_error <= 1'b1;
        reject_pulse          <= 1'b1;
        reject_info           <= {15'd0, bank, address};
      end else if (write_valid && is_start) begin
        loading[bank]          <= 1'b1;
        load_failed[bank]      <= 1'b0;
        bank_valid[bank]       <= 1'b0;
        cost[bank]             <= '0;
        level_rows[bank]       <= '0;
        level_entries[bank]    <= '0;
        tiles_written[bank]    <= '0;
        subbands_written[bank] <= '0;
        plan_table.load_error  <= 1'b0;
        plan_table.plan_cost   <= '0;
      end else if (write_valid && !loading[bank]) begin
        plan_table.load_error <= 1'b1;
        load_error_pulse      <= 1'b1;
        load_error_info       <= cost[bank];
      end else if (write_valid && is_seal) begin
        loading[bank] <= 1'b0;
        if (load_failed[bank] || cost[bank] > 32'(PLAN_BUDGET) || !(&tiles_written[bank])
            || !(&subbands_written[bank])) begin
          plan_table.load_error <= 1'b1;
          load_error_pulse      <= 1'b1;
          load_error_info       <= cost[bank];
        end else begin
          bank_valid[bank] <= 1'b1;
        end
      end else if (write_valid) begin
        cost[bank]           <= cost[bank] + word_cost;
        plan_table.plan_cost <= cost[bank] + word_cost;
        if (word_error) begin
          load_failed[bank] <= 1'b1;
        end
        if (is_tile) begin
          tiles_written[bank][address[TILE_W-1:0]] <= 1'b1;
        end
        if (is_subband) begin
          subbands_written[bank][address[SUBBAND_W-1:0]] <= 1'b1;
        end
        if (is_entry) begin
          if (entry_word.level_end) begin
            level_rows[bank]    <= '0;
            level_entries[bank] <= '0;
          end else begin
            level_rows[bank]    <= next_rows;
            level_entries[bank] <= next_entries;
          end
        end
      end
    end
  end

  // Registered, so that no path runs from active_bank straight back to the
  // register block. The lock of the register block covers the cycle of delay
  // at a flip.
  always_ff @(posedge clk) begin
    if (reset) begin
      plan_table.bank_busy <= 1'b0;
    end else begin
      plan_table.bank_busy <= in_use[!plan_table.active_bank];
    end
  end

  // ---------------------------------------------------------------------------
  // Headers in flops
  // ---------------------------------------------------------------------------
  logic header_write;

  assign header_write = write_valid && !rejected && loading[bank];

  always_ff @(posedge clk) begin
    if (header_write && is_tile) begin
      tile_history[bank][address[TILE_W-1:0]] <= data[7:0];
    end
    if (header_write && is_subband) begin
      subband_header[bank][address[SUBBAND_W-1:0]] <= '{first: word_first, levels: word_levels};
    end
  end

  // ---------------------------------------------------------------------------
  // Entry words, two copies
  // ---------------------------------------------------------------------------
  logic                  ram_write;
  logic [RAM_ADDR_W-1:0] ram_write_address;
  logic [RAM_ADDR_W-1:0] ram_read_address;
  logic [          31:0] ram_read_data;
  logic                  entry_repaired;
  logic                  scrub_repaired;
  logic [RAM_ADDR_W-1:0] check_address;
  logic                  check_bank;
  logic [RAM_ADDR_W-1:0] check_word;

  assign ram_write = header_write && is_entry;
  assign ram_write_address = bank ? RAM_ADDR_W'(PLAN_DEPTH) + RAM_ADDR_W'(address) : RAM_ADDR_W'(address);

  // Words are stored one cycle after their checks, so that the RAM write does
  // not wait for the token handshake of the same cycle. No read can reach the
  // bank being loaded in between.
  logic                  store;
  logic [RAM_ADDR_W-1:0] store_address;
  logic [          31:0] store_data;

  always_ff @(posedge clk) begin
    if (reset) begin
      store         <= 1'b0;
      store_address <= '0;
      store_data    <= '0;
    end else begin
      store         <= ram_write || init_write;
      store_address <= init_write ? RAM_ADDR_W'(init_address) : ram_write_address;
      store_data    <= init_write ? '0 : data;
    end
  end
  assign ram_read_address  = entry_bank ? RAM_ADDR_W'(PLAN_DEPTH) + RAM_ADDR_W'(entry_address) :
                                          RAM_ADDR_W'(entry_address);

  pmt_ecc_ram_mirror #(
      .DATA_W(32),
      .DEPTH (RAM_DEPTH)
  ) u_entries (
      .clk                (clk),
      .reset              (reset),
      .write_enable       (store),
      .write_address      (store_address),
      .write_data         (store_data),
      .read_enable        (entry_read),
      .read_address       (ram_read_address),
      .read_data          (ram_read_data),
      .read_corrected     (entry_corrected),
      .read_repaired      (entry_repaired),
      .read_uncorrectable (entry_uncorrectable),
      .scrub_tick         (scrub_tick),
      .scrub_corrected    (scrub_corrected),
      .scrub_repaired     (scrub_repaired),
      .scrub_uncorrectable(scrub_uncorrectable),
      .check_address      (check_address)
  );

  assign entry_data   = plan_entry_t'(ram_read_data);

  // Repair report: bank and table address of the word
  assign check_bank   = check_address >= RAM_ADDR_W'(PLAN_DEPTH);
  assign check_word   = check_bank ? check_address - RAM_ADDR_W'(PLAN_DEPTH) : check_address;
  assign repair_pulse = entry_repaired || scrub_repaired;
  assign repair_info  = {15'd0, check_bank, 16'(check_word)};

  logic unused_entry_bits;
  assign unused_entry_bits = ^{entry_word.reserved, entry_word.offset, entry_word.b, entry_word.a};

endmodule
