// =============================================================================
// pmt_sb1.sv : stage-1 dedispersion, table-driven FDMT per subband
// =============================================================================

module pmt_sb1 (
    input logic clk,
    input logic reset,

           pmt_token_if.sink          token,
           pmt_tile_read_if.client    tile_read,
           pmt_series_write_if.client series_write,
           pmt_token_if.source        done,
           pmt_table_if.holder        plan_table,
           pmt_count_if.source        count,
           pmt_log_if.source          log,
           pmt_scrub_if.responder     scrub,
    output logic                      cleared
);
  import pmt_pkg::*;
  import pmt_sb_pkg::*;

  // Plan table, two directory copies and four RAMs per lane bank
  localparam int SCRUB_SOURCES = 3 + 4 * LANES1;

  // ---------------------------------------------------------------------------
  // RAM sweep after reset, so the scrubber never meets an unwritten word
  // ---------------------------------------------------------------------------
  localparam int INIT_WORDS = 2 * PLAN_DEPTH;
  localparam int INIT_W = $clog2(INIT_WORDS);

  logic              initializing;
  logic [INIT_W-1:0] init_address;

  assign cleared = !initializing;

  // The lanes take their sweep from flops, one cycle behind
  logic       lanes_init_write;
  logic [9:0] lanes_init_address;

  always_ff @(posedge clk) begin
    if (reset) begin
      lanes_init_write <= 1'b0;
    end else begin
      lanes_init_write <= initializing && 32'(init_address) < 2 * LEVEL_ROWS;
    end
    lanes_init_address <= 10'(init_address);
  end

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

  // ---------------------------------------------------------------------------
  // Plan table
  // ---------------------------------------------------------------------------
  logic            [              1:0] in_use;
  logic                                accept_valid;
  logic                                accept_bank;
  logic                                bank_valid          [2];
  logic            [              7:0] tile_history        [2] [       TILES];
  subband_header_t                     subband_header      [2] [NUM_SUBBANDS];
  logic                                entry_read;
  logic                                entry_bank;
  logic            [  PLAN_ADDR_W-1:0] entry_address;
  plan_entry_t                         entry_data;
  logic                                entry_uncorrectable;
  logic                                entry_corrected;
  logic                                repair_pulse;
  logic            [             31:0] repair_info;
  logic                                reject_pulse;
  logic            [             31:0] reject_info;
  logic                                load_error_pulse;
  logic            [             31:0] load_error_info;
  logic            [SCRUB_SOURCES-1:0] scrub_fixed;
  logic            [SCRUB_SOURCES-1:0] scrub_double;

  pmt_sb1_table u_table (
      .clk                (clk),
      .reset              (reset),
      .plan_table         (plan_table),
      .in_use             (in_use),
      .accept_valid       (accept_valid),
      .accept_bank        (accept_bank),
      .blocked            (initializing),
      .init_write         (initializing),
      .init_address       ((PLAN_ADDR_W + 1)'(init_address)),
      .bank_valid         (bank_valid),
      .tile_history       (tile_history),
      .subband_header     (subband_header),
      .entry_read         (entry_read),
      .entry_bank         (entry_bank),
      .entry_address      (entry_address),
      .entry_data         (entry_data),
      .entry_uncorrectable(entry_uncorrectable),
      .entry_corrected    (entry_corrected),
      .repair_pulse       (repair_pulse),
      .repair_info        (repair_info),
      .reject_pulse       (reject_pulse),
      .reject_info        (reject_info),
      .load_error_pulse   (load_error_pulse),
      .load_error_info    (load_error_info),
      .scrub_tick         (scrub.tick),
      .scrub_corrected    (scrub_fixed[0]),
      .scrub_uncorrectable(scrub_double[0])
  );

  // ---------------------------------------------------------------------------
  // Tile reads
  // ---------------------------------------------------------------------------
  logic                           tile_write;
  logic         [            3:0] tile_write_bank;
  logic         [            6:0] tile_write_address;
  logic         [DRAM_DATA_W-1:0] tile_write_data;
  logic                           slot_loaded        [2];
  block_token_t                   slot_token         [2];
  logic         [     TILE_W-1:0] slot_tile          [2];
  logic         [            7:0] slot_history       [2];
  logic                           slot_invalid       [2];
  logic                           slot_no_plan       [2];
  logic                           slot_release;
  logic                           release_slot;
  logic                           invalid_read_pulse;
  beam_t                          invalid_read_beam;

  pmt_sb1_fetch u_fetch (
      .clk               (clk),
      .reset             (reset),
      .enable            (!initializing),
      .token             (token),
      .tile_read         (tile_read),
      .bank_valid        (bank_valid),
      .tile_history      (tile_history),
      .tile_write        (tile_write),
      .tile_write_bank   (tile_write_bank),
      .tile_write_address(tile_write_address),
      .tile_write_data   (tile_write_data),
      .slot_loaded       (slot_loaded),
      .slot_token        (slot_token),
      .slot_tile         (slot_tile),
      .slot_history      (slot_history),
      .slot_invalid      (slot_invalid),
      .slot_no_plan      (slot_no_plan),
      .slot_release      (slot_release),
      .release_slot      (release_slot),
      .accept_valid      (accept_valid),
      .accept_bank       (accept_bank),
      .invalid_read_pulse(invalid_read_pulse),
      .invalid_read_beam (invalid_read_beam)
  );

  // ---------------------------------------------------------------------------
  // Plan walk and lanes
  // ---------------------------------------------------------------------------
  row_command_t               row;
  logic          [       4:0] writer_count;
  logic                       lanes_bad;
  logic                       block_first_row;
  logic                       block_last_row;
  logic                       tile_done;
  logic                       tile_bad;
  block_token_t               tile_token;
  logic          [TILE_W-1:0] tile_index;
  logic                       table_error_pulse;
  logic                       directory_error_pulse;
  logic                       directory_corrected;
  logic                       push_valid;
  writer_entry_t              push_entry;
  logic                       tile_error_pulse;
  logic                       work_error_pulse;
  logic                       lanes_corrected;
  logic                       queue_corrected;
  logic                       queue_error_pulse;
  block_token_t               queue_error_token;

  pmt_sb1_engine u_engine (
      .clk                  (clk),
      .reset                (reset),
      .slot_loaded          (slot_loaded),
      .slot_token           (slot_token),
      .slot_tile            (slot_tile),
      .slot_history         (slot_history),
      .slot_invalid         (slot_invalid),
      .slot_no_plan         (slot_no_plan),
      .slot_release         (slot_release),
      .release_slot         (release_slot),
      .subband_header       (subband_header),
      .entry_read           (entry_read),
      .entry_bank           (entry_bank),
      .entry_address        (entry_address),
      .entry_data           (entry_data),
      .entry_uncorrectable  (entry_uncorrectable),
      .row                  (row),
      .writer_count         (writer_count),
      .lanes_bad            (lanes_bad),
      .init_write           (initializing && 32'(init_address) < 512),
      .init_address         (9'(init_address)),
      .block_first_row      (block_first_row),
      .block_last_row       (block_last_row),
      .tile_done            (tile_done),
      .tile_bad             (tile_bad),
      .tile_token           (tile_token),
      .tile_index           (tile_index),
      .table_error_pulse    (table_error_pulse),
      .directory_error_pulse(directory_error_pulse),
      .directory_corrected  (directory_corrected),
      .scrub_tick           (scrub.tick),
      .scrub_corrected      (scrub_fixed[2:1]),
      .scrub_uncorrectable  (scrub_double[2:1])
  );

  pmt_sb1_lanes u_lanes (
      .clk                (clk),
      .reset              (reset),
      .tile_write         (tile_write),
      .tile_write_bank    (tile_write_bank),
      .tile_write_address (tile_write_address),
      .tile_write_data    (tile_write_data),
      .row                (row),
      .init_write         (lanes_init_write),
      .init_address       (lanes_init_address),
      .push_valid         (push_valid),
      .push_entry         (push_entry),
      .lanes_bad          (lanes_bad),
      .tile_error_pulse   (tile_error_pulse),
      .work_error_pulse   (work_error_pulse),
      .read_corrected     (lanes_corrected),
      .scrub_tick         (scrub.tick),
      .scrub_corrected    (scrub_fixed[SCRUB_SOURCES-1:3]),
      .scrub_uncorrectable(scrub_double[SCRUB_SOURCES-1:3])
  );

  pmt_sb1_writer u_writer (
      .clk              (clk),
      .reset            (reset),
      .push_valid       (push_valid),
      .push_entry       (push_entry),
      .count            (writer_count),
      .series_write     (series_write),
      .done             (done),
      .queue_corrected  (queue_corrected),
      .queue_error_pulse(queue_error_pulse),
      .queue_error_token(queue_error_token)
  );

  // ---------------------------------------------------------------------------
  // Bank use: from token acceptance to the done token
  // ---------------------------------------------------------------------------
  // done.ready reaches flops through one gate of pmt_pick. The bank counts
  // take their next value with and without the done token taken, and the
  // BLOCKS count follows the taken token one cycle later.
  logic  [2:0] use_count          [2];
  logic  [2:0] count_if_taken     [2];
  logic  [2:0] count_if_kept      [2];
  logic  [5:0] use_count_next;
  logic        block_counted;
  logic        block_counted_next;
  beam_t       block_counted_beam;

  always_comb begin
    for (int b = 0; b < 2; b++) begin
      logic accepted;
      logic finished;
      accepted          = accept_valid && accept_bank == 1'(b);
      finished          = done.valid && done.token.bank == 1'(b);
      count_if_kept[b]  = use_count[b] + 3'(accepted);
      count_if_taken[b] = use_count[b] + 3'(accepted) - 3'(finished);
      if (reset) begin
        count_if_kept[b]  = '0;
        count_if_taken[b] = '0;
      end
    end
  end

  pmt_pick #(
      .WIDTH(7)
  ) u_done_pick (
      .select  (done.ready),
      .select_n(!done.ready),
      .chosen  ({!reset && done.valid, count_if_taken[1], count_if_taken[0]}),
      .other   ({1'b0, count_if_kept[1], count_if_kept[0]}),
      .result  ({block_counted_next, use_count_next})
  );

  always_ff @(posedge clk) begin
    {use_count[1], use_count[0]} <= use_count_next;
    block_counted                <= block_counted_next;
    block_counted_beam           <= done.token.beam;
  end

  assign in_use[0] = use_count[0] != '0;
  assign in_use[1] = use_count[1] != '0;

  // ---------------------------------------------------------------------------
  // Overrun: compute time of one beam-block
  // ---------------------------------------------------------------------------
  logic        block_active;
  logic [31:0] block_cycles;
  logic        overrun_pulse;

  always_ff @(posedge clk) begin
    if (reset) begin
      block_active <= 1'b0;
      block_cycles <= '0;
    end else if (block_first_row) begin
      block_active <= 1'b1;
      block_cycles <= '0;
    end else if (block_last_row) begin
      block_active <= 1'b0;
    end else if (block_active && block_cycles != '1) begin
      block_cycles <= block_cycles + 1'b1;
    end
  end

  assign overrun_pulse = block_last_row && block_cycles > 32'(BEAM_BLOCK_CYCLES);

  // ---------------------------------------------------------------------------
  // Scrub and error reports
  // ---------------------------------------------------------------------------
  logic         [SCRUB_SUM_W-1:0] corrected_sum;
  logic         [SCRUB_SUM_W-1:0] uncorrectable_sum;
  logic                           double_error;
  logic                           tile_no_plan;
  logic                           queue_error_only;
  block_token_t                   error_token;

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

  assign scrub.corrected = SCRUB_COUNT_W'(corrected_sum);
  assign scrub.uncorrectable = SCRUB_COUNT_W'(uncorrectable_sum);
  assign double_error     = table_error_pulse || directory_error_pulse || tile_error_pulse
                            || work_error_pulse || queue_error_pulse;
  assign queue_error_only = !(table_error_pulse || directory_error_pulse || tile_error_pulse
                              || work_error_pulse);
  assign error_token = queue_error_only ? queue_error_token : tile_token;
  assign tile_no_plan = slot_no_plan[release_slot];

  // ---------------------------------------------------------------------------
  // Counters and log
  // ---------------------------------------------------------------------------
  logic  [ COUNTERS-1:0] count_pulse;
  beam_t                 count_beam   [ COUNTERS];
  logic  [LOG_CODES-1:0] log_pulse;
  beam_t                 log_beam     [LOG_CODES];
  logic  [         31:0] log_info     [LOG_CODES];
  logic  [          3:0] error_memory;

  always_comb begin
    if (table_error_pulse) begin
      error_memory = MEMORY_TABLE;
    end else if (tile_error_pulse) begin
      error_memory = MEMORY_TILE;
    end else if (queue_error_only) begin
      error_memory = MEMORY_QUEUE;
    end else begin
      error_memory = MEMORY_WORK;
    end
  end

  always_comb begin
    for (int id = 0; id < COUNTERS; id++) begin
      count_beam[id] = '0;
    end
    count_pulse = '0;
    count_pulse[COUNT_BLOCKS] = block_counted;
    count_beam[COUNT_BLOCKS] = block_counted_beam;
    count_pulse[COUNT_INVALID_UNITS] = tile_done && tile_bad;
    count_beam[COUNT_INVALID_UNITS] = tile_token.beam;
    count_pulse[COUNT_OVERRUNS] = overrun_pulse;
    count_beam[COUNT_OVERRUNS] = tile_token.beam;
    count_pulse[COUNT_TABLE_REJECTS] = reject_pulse;
    count_pulse[COUNT_LOAD_ERRORS] = load_error_pulse;
    count_pulse[COUNT_ECC_CORRECTED]     = entry_corrected || directory_corrected || lanes_corrected
                                           || queue_corrected || |scrub.corrected;
    count_pulse[COUNT_ECC_UNCORRECTABLE] = double_error || |scrub.uncorrectable;
    count_pulse[COUNT_NO_TABLE] = block_last_row && tile_no_plan;
    count_beam[COUNT_NO_TABLE] = tile_token.beam;
    count_pulse[COUNT_INVALID_READS] = invalid_read_pulse;
    count_beam[COUNT_INVALID_READS] = invalid_read_beam;
    count_pulse[COUNT_TABLE_REPAIRS] = repair_pulse;
  end

  always_comb begin
    for (int code = 0; code < LOG_CODES; code++) begin
      log_beam[code] = tile_token.beam;
      log_info[code] = 32'(tile_token.block);
    end
    log_pulse                   = '0;
    log_pulse[LOG_OVERRUN]      = overrun_pulse;
    log_pulse[LOG_REJECT]       = reject_pulse;
    log_beam[LOG_REJECT]        = '0;
    log_info[LOG_REJECT]        = reject_info;
    log_pulse[LOG_LOAD_ERROR]   = load_error_pulse;
    log_beam[LOG_LOAD_ERROR]    = '0;
    log_info[LOG_LOAD_ERROR]    = load_error_info;
    log_pulse[LOG_DOUBLE_ERROR] = double_error;
    log_beam[LOG_DOUBLE_ERROR]  = error_token.beam;
    log_info[LOG_DOUBLE_ERROR]  = {error_memory, 1'b0, error_token.block[26:0]};
    log_pulse[LOG_NO_TABLE]     = block_last_row && tile_no_plan;
    log_pulse[LOG_INVALID_UNIT] = tile_done && tile_bad;
    log_info[LOG_INVALID_UNIT]  = {8'(tile_index), tile_token.block[23:0]};
    log_pulse[LOG_REPAIRED]     = repair_pulse;
    log_beam[LOG_REPAIRED]      = '0;
    log_info[LOG_REPAIRED]      = repair_info;
  end

  logic unused_token_bits;
  assign unused_token_bits = tile_token.bank ^ tile_token.epoch_start ^ error_token.bank ^ error_token.epoch_start;

  pmt_sb_events #(
      .UNIT       (UNIT_SB1),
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
