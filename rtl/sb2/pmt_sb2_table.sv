// =============================================================================
// pmt_sb2_table.sv : stage-2 delay table, two banks, loader checks
// =============================================================================

module pmt_sb2_table (
    input logic clk,
    input logic reset,

    // Only the maximum delay is used here
    /* verilator lint_off UNUSEDSIGNAL */
    input pmt_pkg::cfg_memory_t cfg_memory,
    /* verilator lint_on UNUSEDSIGNAL */
    pmt_table_if.holder         delay_table,

    // Bank use by tokens inside the unit
    input logic [1:0] in_use,
    input logic       accept_valid,
    input logic       accept_bank,
    input logic       blocked,

    output logic bank_valid[2],

    // Reads of the window issue
    input  logic                                 read,
    input  logic                                 read_bank,
    input  logic [pmt_sb_pkg::DELAY_ENTRY_W-1:0] read_entry,
    output logic [                         31:0] read_first,
    output logic [                         31:0] read_second,
    output logic                                 read_uncorrectable,
    output logic                                 read_corrected,

    // Reset sweep
    input logic                               init_write,
    input logic [pmt_sb_pkg::DELAY_ENTRY_W:0] init_address,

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

  localparam int RAM_DEPTH = 2 * DELAY_ENTRIES;
  localparam int RAM_ADDR_W = DELAY_ENTRY_W + 1;

  // ---------------------------------------------------------------------------
  // Write decode
  // ---------------------------------------------------------------------------
  logic        write_valid;
  logic        bank;
  logic [15:0] address;
  logic [31:0] data;
  logic        rejected;
  logic        is_start;
  logic        is_seal;
  logic        is_word;
  logic [11:0] depth_needed;
  logic [12:0] depth_allowed;
  logic        word_error;

  assign write_valid = delay_table.write_valid;
  assign bank = delay_table.write_bank;
  assign address = delay_table.write_address;
  assign data = delay_table.write_data;
  assign rejected      = write_valid && ((bank == delay_table.active_bank) || in_use[bank] || blocked
                                         || (accept_valid && accept_bank == bank));
  assign is_start = address == TABLE_START;
  assign is_seal = address == TABLE_SEAL;
  assign is_word = address < 16'(DELAY_DEPTH);
  assign depth_needed = 12'(data[26:16]) + 12'd15;
  assign depth_allowed = {cfg_memory.max_delay_blocks, 5'd0};
  assign word_error = !is_word || (!address[0] && 13'(depth_needed) > depth_allowed);

  // ---------------------------------------------------------------------------
  // Load state per bank
  // ---------------------------------------------------------------------------
  logic        loading    [2];
  logic        load_failed[2];
  logic [31:0] deepest    [2];

  always_ff @(posedge clk) begin
    if (reset) begin
      for (int b = 0; b < 2; b++) begin
        loading[b]     <= 1'b0;
        load_failed[b] <= 1'b0;
        bank_valid[b]  <= 1'b0;
        deepest[b]     <= '0;
      end
      delay_table.load_error <= 1'b0;
      delay_table.plan_cost  <= '0;
      reject_pulse           <= 1'b0;
      reject_info            <= '0;
      load_error_pulse       <= 1'b0;
      load_error_info        <= '0;
    end else begin
      reject_pulse     <= 1'b0;
      load_error_pulse <= 1'b0;
      if (rejected) begin
        delay_table.load_error <= 1'b1;
        reject_pulse           <= 1'b1;
        reject_info            <= {15'd0, bank, address};
      end else if (write_valid && is_start) begin
        loading[bank]          <= 1'b1;
        load_failed[bank]      <= 1'b0;
        bank_valid[bank]       <= 1'b0;
        deepest[bank]          <= '0;
        delay_table.load_error <= 1'b0;
        delay_table.plan_cost  <= '0;
      end else if (write_valid && !loading[bank]) begin
        delay_table.load_error <= 1'b1;
        load_error_pulse       <= 1'b1;
        load_error_info        <= deepest[bank];
      end else if (write_valid && is_seal) begin
        loading[bank] <= 1'b0;
        if (load_failed[bank]) begin
          delay_table.load_error <= 1'b1;
          load_error_pulse       <= 1'b1;
          load_error_info        <= deepest[bank];
        end else begin
          bank_valid[bank] <= 1'b1;
        end
      end else if (write_valid) begin
        if (word_error) begin
          load_failed[bank] <= 1'b1;
        end
        if (is_word && !address[0] && 32'(depth_needed) > deepest[bank]) begin
          deepest[bank]         <= 32'(depth_needed);
          delay_table.plan_cost <= 32'(depth_needed);
        end
      end
    end
  end

  // Registered, so that no path runs from active_bank straight back to the
  // register block. The lock of the register block covers the cycle of delay
  // at a flip.
  always_ff @(posedge clk) begin
    if (reset) begin
      delay_table.bank_busy <= 1'b0;
    end else begin
      delay_table.bank_busy <= in_use[!delay_table.active_bank];
    end
  end

  // ---------------------------------------------------------------------------
  // Storage: first and second word of every group and subband, two copies each
  // ---------------------------------------------------------------------------
  logic                  store;
  logic [RAM_ADDR_W-1:0] store_address;
  logic [RAM_ADDR_W-1:0] read_address;
  logic [           1:0] errors;
  logic [           1:0] fixes;
  logic [           1:0] repairs;
  logic [           1:0] scrub_fixed;
  logic [           1:0] scrub_double;
  logic [           1:0] scrub_repairs;
  logic [           1:0] word_repaired;
  logic [RAM_ADDR_W-1:0] check_address [2];
  logic [          31:0] store_data;
  logic [           1:0] store_word;

  // Words are stored one cycle after their checks, so that the RAM write does
  // not wait for the token handshake of the same cycle. No read can reach the
  // bank being loaded in between.
  assign store = init_write || (write_valid && !rejected && loading[bank] && is_word);

  always_ff @(posedge clk) begin
    if (reset) begin
      store_word    <= '0;
      store_address <= '0;
      store_data    <= '0;
    end else begin
      store_word    <= {store && (init_write || address[0]), store && (init_write || !address[0])};
      store_address <= init_write ? init_address : {bank, address[DELAY_ENTRY_W:1]};
      store_data    <= init_write ? '0 : data;
    end
  end

  assign read_address = {read_bank, read_entry};

  pmt_ecc_ram_mirror #(
      .DATA_W(32),
      .DEPTH (RAM_DEPTH)
  ) u_first (
      .clk                (clk),
      .reset              (reset),
      .write_enable       (store_word[0]),
      .write_address      (store_address),
      .write_data         (store_data),
      .read_enable        (read),
      .read_address       (read_address),
      .read_data          (read_first),
      .read_corrected     (fixes[0]),
      .read_repaired      (repairs[0]),
      .read_uncorrectable (errors[0]),
      .scrub_tick         (scrub_tick),
      .scrub_corrected    (scrub_fixed[0]),
      .scrub_repaired     (scrub_repairs[0]),
      .scrub_uncorrectable(scrub_double[0]),
      .check_address      (check_address[0])
  );

  pmt_ecc_ram_mirror #(
      .DATA_W(32),
      .DEPTH (RAM_DEPTH)
  ) u_second (
      .clk                (clk),
      .reset              (reset),
      .write_enable       (store_word[1]),
      .write_address      (store_address),
      .write_data         (store_data),
      .read_enable        (read),
      .read_address       (read_address),
      .read_data          (read_second),
      .read_corrected     (fixes[1]),
      .read_repaired      (repairs[1]),
      .read_uncorrectable (errors[1]),
      .scrub_tick         (scrub_tick),
      .scrub_corrected    (scrub_fixed[1]),
      .scrub_repaired     (scrub_repairs[1]),
      .scrub_uncorrectable(scrub_double[1]),
      .check_address      (check_address[1])
  );

  assign read_uncorrectable  = |errors;
  assign read_corrected      = |fixes;
  assign scrub_corrected     = |scrub_fixed;
  assign scrub_uncorrectable = |scrub_double;

  // Repair report: bank and table address of the first word repaired
  logic                  repair_second;
  logic [RAM_ADDR_W-1:0] repair_entry;

  assign word_repaired = repairs | scrub_repairs;
  assign repair_pulse = |word_repaired;
  assign repair_second = !word_repaired[0];
  assign repair_entry = repair_second ? check_address[1] : check_address[0];
  assign repair_info = {
    15'd0, repair_entry[RAM_ADDR_W-1], 16'({repair_entry[RAM_ADDR_W-2:0], repair_second})
  };

endmodule
