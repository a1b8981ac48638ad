// =============================================================================
// pmt_sb2.sv : stage-2 dedispersion, fine-trial summation
// =============================================================================

module pmt_sb2 (
    input logic clk,
    input logic reset,

    input pmt_pkg::cfg_memory_t cfg_memory,

    pmt_token_if.sink         token,
    pmt_window_read_if.client window_read,
    pmt_fine_if.source        fine,
    pmt_token_if.source       done,
    pmt_table_if.holder       delay_table,
    pmt_count_if.source       count,
    pmt_log_if.source         log,
    pmt_scrub_if.responder    scrub,

    output logic busy,

    output logic cleared
);
  import pmt_pkg::*;
  import pmt_sb_pkg::*;

  // Delay table, then the RAMs of the summation
  localparam int SCRUB_SOURCES = 1 + SUM_SCRUB_SOURCES;

  // ---------------------------------------------------------------------------
  // RAM sweep after reset, so the scrubber never meets an unwritten word
  // ---------------------------------------------------------------------------
  localparam int INIT_WORDS = 2 * DELAY_ENTRIES > 8 * NUM_SUBBANDS ? 2 * DELAY_ENTRIES : 8 * NUM_SUBBANDS;
  localparam int INIT_W = $clog2(INIT_WORDS);

  logic              initializing;
  logic [INIT_W-1:0] init_address;
  logic              init_table;
  logic              init_cache;

  assign cleared = !initializing;

  always_ff @(posedge clk) begin
    if (reset) begin
      initializing <= 1'b1;
      init_address <= '0;
    end else if (initializing) begin
      init_address <= init_address + 1'b1;
      if (init_address == INIT_W'(INIT_WORDS - 1)) begin
        initializing <= 1'b0;
      end
    end
  end

  assign init_table = initializing && 32'(init_address) < 2 * DELAY_ENTRIES;
  assign init_cache = initializing && 32'(init_address) < 8 * NUM_SUBBANDS;

  // ---------------------------------------------------------------------------
  // Delay table
  // ---------------------------------------------------------------------------
  logic [              1:0] in_use;
  logic                     accept_valid;
  logic                     accept_bank;
  logic                     bank_valid          [2];
  logic                     table_read;
  logic                     table_bank;
  logic [DELAY_ENTRY_W-1:0] table_entry;
  logic [             31:0] table_first;
  logic [             31:0] table_second;
  logic                     table_uncorrectable;
  logic                     table_corrected;
  logic                     repair_pulse;
  logic [             31:0] repair_info;
  logic                     reject_pulse;
  logic [             31:0] reject_info;
  logic                     load_error_pulse;
  logic [             31:0] load_error_info;
  logic [SCRUB_SOURCES-1:0] scrub_fixed;
  logic [SCRUB_SOURCES-1:0] scrub_double;

  pmt_sb2_table u_table (
      .clk                (clk),
      .reset              (reset),
      .cfg_memory         (cfg_memory),
      .delay_table        (delay_table),
      .in_use             (in_use),
      .accept_valid       (accept_valid),
      .accept_bank        (accept_bank),
      .blocked            (initializing),
      .bank_valid         (bank_valid),
      .read               (table_read),
      .read_bank          (table_bank),
      .read_entry         (table_entry),
      .read_first         (table_first),
      .read_second        (table_second),
      .read_uncorrectable (table_uncorrectable),
      .read_corrected     (table_corrected),
      .init_write         (init_table),
      .init_address       ((DELAY_ENTRY_W + 1)'(init_address)),
      .reject_pulse       (reject_pulse),
      .reject_info        (reject_info),
      .load_error_pulse   (load_error_pulse),
      .load_error_info    (load_error_info),
      .repair_pulse       (repair_pulse),
      .repair_info        (repair_info),
      .scrub_tick         (scrub.tick),
      .scrub_corrected    (scrub_fixed[0]),
      .scrub_uncorrectable(scrub_double[0])
  );

  // ---------------------------------------------------------------------------
  // Window requests
  // ---------------------------------------------------------------------------
  logic                            cache_write;
  logic                            cache_upper;
  logic         [   SUBBAND_W+2:0] cache_address;
  logic         [ DRAM_DATA_W-1:0] cache_data;
  logic                            params_write;
  logic         [   SUBBAND_W+1:0] params_address;
  logic         [            35:0] params_data;
  logic                            slot_started       [3];
  block_token_t                    slot_token         [3];
  logic         [     GROUP_W-1:0] slot_group         [3];
  logic         [NUM_SUBBANDS-1:0] slot_arrived       [3];
  logic         [NUM_SUBBANDS-1:0] slot_invalid       [3];
  logic                            slot_free;
  logic         [             1:0] free_slot;
  logic                            no_table_pulse;
  beam_t                           no_table_beam;
  logic         [            31:0] no_table_info;
  logic                            invalid_read_pulse;
  beam_t                           invalid_read_beam;
  logic                            table_error_pulse;
  // Bank and epoch of the issue token are not reported
  /* verilator lint_off UNUSEDSIGNAL */
  block_token_t                    issue_token;
  /* verilator lint_on UNUSEDSIGNAL */

  pmt_sb2_issue u_issue (
      .clk                (clk),
      .reset              (reset),
      .enable             (!initializing),
      .token              (token),
      .window_read        (window_read),
      .done               (done),
      .bank_valid         (bank_valid),
      .table_read         (table_read),
      .table_bank         (table_bank),
      .table_entry        (table_entry),
      .table_first        (table_first),
      .table_second       (table_second),
      .table_uncorrectable(table_uncorrectable),
      .cache_write        (cache_write),
      .cache_upper        (cache_upper),
      .cache_address      (cache_address),
      .cache_data         (cache_data),
      .params_write       (params_write),
      .params_address     (params_address),
      .params_data        (params_data),
      .slot_started       (slot_started),
      .slot_token         (slot_token),
      .slot_group         (slot_group),
      .slot_arrived       (slot_arrived),
      .slot_invalid       (slot_invalid),
      .slot_free          (slot_free),
      .free_slot          (free_slot),
      .accept_valid       (accept_valid),
      .accept_bank        (accept_bank),
      .no_table_pulse     (no_table_pulse),
      .no_table_beam      (no_table_beam),
      .no_table_info      (no_table_info),
      .invalid_read_pulse (invalid_read_pulse),
      .invalid_read_beam  (invalid_read_beam),
      .table_error_pulse  (table_error_pulse),
      .issue_token        (issue_token)
  );

  // ---------------------------------------------------------------------------
  // Summation
  // ---------------------------------------------------------------------------
  logic                       group_done;
  logic                       group_bad;
  // Bank and epoch of the group token are not reported
  /* verilator lint_off UNUSEDSIGNAL */
  block_token_t               group_token;
  /* verilator lint_on UNUSEDSIGNAL */
  logic         [GROUP_W-1:0] group_index;
  logic                       block_finished;
  logic                       finished_bank;
  // Bank and epoch of the error token are not reported
  /* verilator lint_off UNUSEDSIGNAL */
  block_token_t               error_token;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                       sum_error_pulse;
  logic                       sum_corrected;

  pmt_sb2_sum u_sum (
      .clk                (clk),
      .reset              (reset),
      .cache_write        (cache_write),
      .cache_upper        (cache_upper),
      .cache_address      (cache_address),
      .cache_data         (cache_data),
      .params_write       (params_write),
      .params_address     (params_address),
      .params_data        (params_data),
      .slot_started       (slot_started),
      .slot_token         (slot_token),
      .slot_group         (slot_group),
      .slot_arrived       (slot_arrived),
      .slot_invalid       (slot_invalid),
      .slot_free          (slot_free),
      .free_slot          (free_slot),
      .init_write         (init_cache),
      .init_address       ((SUBBAND_W + 3)'(init_address)),
      .fine               (fine),
      // Lane activity is not reported, because busy at the port spans a token
      /* verilator lint_off PINCONNECTEMPTY */
      .busy               (),
      /* verilator lint_on PINCONNECTEMPTY */
      .group_done         (group_done),
      .group_bad          (group_bad),
      .group_token        (group_token),
      .group_index        (group_index),
      .error_token        (error_token),
      .block_finished     (block_finished),
      .finished_bank      (finished_bank),
      .error_pulse        (sum_error_pulse),
      .read_corrected     (sum_corrected),
      .scrub_tick         (scrub.tick),
      .scrub_corrected    (scrub_fixed[SCRUB_SOURCES-1:1]),
      .scrub_uncorrectable(scrub_double[SCRUB_SOURCES-1:1])
  );

  logic [2:0] use_count[2];

  // Busy while any beam-block is between token acceptance and its last fine
  // sample, so window-fetch stalls count against the stage-2 budget
  assign busy = use_count[0] != '0 || use_count[1] != '0;

  // ---------------------------------------------------------------------------
  // Bank use: from token acceptance to the last fine sample
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (reset) begin
      use_count[0] <= '0;
      use_count[1] <= '0;
    end else begin
      for (int b = 0; b < 2; b++) begin
        if ((accept_valid && accept_bank == 1'(b)) && !(block_finished && finished_bank == 1'(b))) begin
          use_count[b] <= use_count[b] + 1'b1;
        end else if (!(accept_valid && accept_bank == 1'(b)) && (block_finished && finished_bank == 1'(b))) begin
          use_count[b] <= use_count[b] - 1'b1;
        end
      end
    end
  end

  assign in_use[0] = use_count[0] != '0;
  assign in_use[1] = use_count[1] != '0;

  // ---------------------------------------------------------------------------
  // Scrub, counters and log
  // ---------------------------------------------------------------------------
  logic [SCRUB_SUM_W-1:0] corrected_sum;
  logic [SCRUB_SUM_W-1:0] uncorrectable_sum;
  logic                   double_error;

  // Every report of a cycle counts, so the sums are registered, not queued
  always_ff @(posedge clk) begin
    if (reset) begin
      corrected_sum     <= '0;
      uncorrectable_sum <= '0;
    end else begin
      corrected_sum     <= report_sum(REPORTS_MAX'(scrub_fixed));
      uncorrectable_sum <= report_sum(REPORTS_MAX'(scrub_double));
    end
  end

  assign scrub.corrected     = SCRUB_COUNT_W'(corrected_sum);
  assign scrub.uncorrectable = SCRUB_COUNT_W'(uncorrectable_sum);
  assign double_error        = table_error_pulse || sum_error_pulse;

  logic  [ COUNTERS-1:0] count_pulse;
  beam_t                 count_beam  [ COUNTERS];
  logic  [LOG_CODES-1:0] log_pulse;
  beam_t                 log_beam    [LOG_CODES];
  logic  [         31:0] log_info    [LOG_CODES];

  always_comb begin
    for (int id = 0; id < COUNTERS; id++) begin
      count_beam[id] = '0;
    end
    count_pulse                          = '0;
    count_pulse[COUNT_BLOCKS]            = block_finished;
    count_beam[COUNT_BLOCKS]             = fine.beam;
    count_pulse[COUNT_INVALID_UNITS]     = group_done && group_bad;
    count_beam[COUNT_INVALID_UNITS]      = group_token.beam;
    count_pulse[COUNT_TABLE_REJECTS]     = reject_pulse;
    count_pulse[COUNT_LOAD_ERRORS]       = load_error_pulse;
    count_pulse[COUNT_ECC_CORRECTED]     = table_corrected || sum_corrected || |scrub.corrected;
    count_pulse[COUNT_ECC_UNCORRECTABLE] = double_error || |scrub.uncorrectable;
    count_pulse[COUNT_NO_TABLE]          = no_table_pulse;
    count_beam[COUNT_NO_TABLE]           = no_table_beam;
    count_pulse[COUNT_INVALID_READS]     = invalid_read_pulse;
    count_beam[COUNT_INVALID_READS]      = invalid_read_beam;
    count_pulse[COUNT_TABLE_REPAIRS]     = repair_pulse;
  end

  always_comb begin
    for (int code = 0; code < LOG_CODES; code++) begin
      log_beam[code] = '0;
      log_info[code] = '0;
    end
    log_pulse = '0;
    log_pulse[LOG_REJECT] = reject_pulse;
    log_info[LOG_REJECT] = reject_info;
    log_pulse[LOG_LOAD_ERROR] = load_error_pulse;
    log_info[LOG_LOAD_ERROR] = load_error_info;
    log_pulse[LOG_DOUBLE_ERROR] = double_error;
    log_beam[LOG_DOUBLE_ERROR] = table_error_pulse ? issue_token.beam : error_token.beam;
    if (table_error_pulse) begin
      log_info[LOG_DOUBLE_ERROR] = {MEMORY_TABLE, 1'b0, issue_token.block[26:0]};
    end else begin
      log_info[LOG_DOUBLE_ERROR] = {MEMORY_TILE, 1'b0, error_token.block[26:0]};
    end
    log_pulse[LOG_NO_TABLE] = no_table_pulse;
    log_beam[LOG_NO_TABLE] = no_table_beam;
    log_info[LOG_NO_TABLE] = no_table_info;
    log_pulse[LOG_INVALID_UNIT] = group_done && group_bad;
    log_beam[LOG_INVALID_UNIT] = group_token.beam;
    log_info[LOG_INVALID_UNIT] = {8'(group_index), group_token.block[23:0]};
    log_pulse[LOG_REPAIRED] = repair_pulse;
    log_info[LOG_REPAIRED] = repair_info;
  end

  pmt_sb_events #(
      .UNIT       (UNIT_SB2),
      .COUNTERS   (COUNTERS),
      .CODES      (LOG_CODES),
      .PER_BEAM   (COUNT_PER_BEAM),
      .BEAM_COUNTS(COUNT_BEAM_COUNTS)
  ) u_events (
      .clk        (clk),
      .reset      (reset),
      .count_pulse(count_pulse),
      .count_beam (count_beam),
      .log_pulse  (log_pulse),
      .log_beam   (log_beam),
      .log_info   (log_info),
      .count      (count),
      .log        (log)
  );

endmodule
