// =============================================================================
// tb_throughput.sv : stage-2 load and spectrum drops at full load
// =============================================================================

`timescale 1ns / 1ps

module tb_throughput;
  import pmt_pkg::*;

  // ---------------------------------------------------------------------------
  // Load and run length
  // ---------------------------------------------------------------------------
  // The full-load pace is 0.625 channel-samples per cycle, one spectrum every
  // 1,638.4 cycles. The pace accumulator counts in fifths of a cycle.
  localparam int PACE_STEP = 5;
  localparam int PACE_PERIOD = 5 * NUM_CHANNELS * 8 / 5;
  localparam int ROUND_SPECTRA = BLOCK_SPECTRA * NUM_BEAMS;
  localparam int TARGET_PERMILLE = 700;
  localparam int INIT_CYCLES = 30_000;
  localparam int STALL_LIMIT = 2_000_000;

  localparam logic [15:0] TABLE_START = 16'hFFF0;
  localparam logic [15:0] TABLE_SEAL = 16'hFFF1;

  // Counter ids read from the unit counter ports
  localparam int MEM_WINDOW_READ_ERROR = 7;
  localparam int MEM_WINDOW_FLAGGED = 9;
  localparam int MEM_WINDOW_BAD_SLOT = 11;
  localparam int MEM_WINDOW_GUARD = 13;
  localparam int MEM_TILE_GUARD = 12;
  localparam int MEM_TIMEOUT_ID0 = 14;
  localparam int MEM_COUNTERS = 32;
  localparam int SB_OVERRUNS = 2;
  localparam int SB_INVALID_UNITS = 1;
  localparam int SB_COUNTERS = 16;

  // ---------------------------------------------------------------------------
  // Clock and reset
  // ---------------------------------------------------------------------------
  logic clk = 1'b0;
  logic reset;

  always #1.25 clk = ~clk;

  // ---------------------------------------------------------------------------
  // Unit connections, as in the top level
  // ---------------------------------------------------------------------------
  pmt_spectrum_if spectrum ();
  pmt_token_if sb1_token ();
  pmt_token_if sb1_done ();
  pmt_token_if sb2_token ();
  pmt_token_if sb2_done ();
  pmt_tile_read_if tile_read ();
  pmt_series_write_if series_write ();
  pmt_window_read_if window_read ();
  pmt_fine_if fine ();
  pmt_table_if plan_table ();
  pmt_table_if delay_table ();
  pmt_count_if count_mem ();
  pmt_count_if count_sb1 ();
  pmt_count_if count_sb2 ();
  pmt_log_if log_mem ();
  pmt_log_if log_sb1 ();
  pmt_log_if log_sb2 ();
  pmt_scrub_if scrub_sb1 ();
  pmt_scrub_if scrub_sb2 ();

  cfg_memory_t                     cfg_memory;
  logic                            fatal_error;
  logic                            stage2_busy;
  logic                            current_bank;

  logic        [    DRAM_ID_W-1:0] awid;
  logic        [  DRAM_ADDR_W-1:0] awaddr;
  logic        [              7:0] awlen;
  logic        [              2:0] awsize;
  logic        [              1:0] awburst;
  logic                            awvalid;
  logic                            awready;
  logic        [  DRAM_DATA_W-1:0] wdata;
  logic        [DRAM_DATA_W/8-1:0] wstrb;
  logic                            wlast;
  logic                            wvalid;
  logic                            wready;
  logic        [    DRAM_ID_W-1:0] bid;
  logic        [              1:0] bresp;
  logic                            bvalid;
  logic                            bready;
  logic        [    DRAM_ID_W-1:0] arid;
  logic        [  DRAM_ADDR_W-1:0] araddr;
  logic        [              7:0] arlen;
  logic        [              2:0] arsize;
  logic        [              1:0] arburst;
  logic                            arvalid;
  logic                            arready;
  logic        [    DRAM_ID_W-1:0] rid;
  logic        [  DRAM_DATA_W-1:0] rdata;
  logic        [              1:0] rresp;
  logic                            rlast;
  logic                            rvalid;
  logic                            rready;

  pmt_mem u_mem (
      .clk               (clk),
      .reset             (reset),
      .cfg_memory        (cfg_memory),
      .m_axi_dram_awid   (awid),
      .m_axi_dram_awaddr (awaddr),
      .m_axi_dram_awlen  (awlen),
      .m_axi_dram_awsize (awsize),
      .m_axi_dram_awburst(awburst),
      .m_axi_dram_awvalid(awvalid),
      .m_axi_dram_awready(awready),
      .m_axi_dram_wdata  (wdata),
      .m_axi_dram_wstrb  (wstrb),
      .m_axi_dram_wlast  (wlast),
      .m_axi_dram_wvalid (wvalid),
      .m_axi_dram_wready (wready),
      .m_axi_dram_bid    (bid),
      .m_axi_dram_bresp  (bresp),
      .m_axi_dram_bvalid (bvalid),
      .m_axi_dram_bready (bready),
      .m_axi_dram_arid   (arid),
      .m_axi_dram_araddr (araddr),
      .m_axi_dram_arlen  (arlen),
      .m_axi_dram_arsize (arsize),
      .m_axi_dram_arburst(arburst),
      .m_axi_dram_arvalid(arvalid),
      .m_axi_dram_arready(arready),
      .m_axi_dram_rid    (rid),
      .m_axi_dram_rdata  (rdata),
      .m_axi_dram_rresp  (rresp),
      .m_axi_dram_rlast  (rlast),
      .m_axi_dram_rvalid (rvalid),
      .m_axi_dram_rready (rready),
      .spectrum          (spectrum),
      .sb1_token         (sb1_token),
      .tile_read         (tile_read),
      .series_write      (series_write),
      .sb1_done          (sb1_done),
      .sb2_token         (sb2_token),
      .window_read       (window_read),
      .sb2_done          (sb2_done),
      .count             (count_mem),
      .log               (log_mem),
      .fatal_error       (fatal_error)
  );

  pmt_sb1 u_sb1 (
      .clk         (clk),
      .reset       (reset),
      .token       (sb1_token),
      .tile_read   (tile_read),
      .series_write(series_write),
      .done        (sb1_done),
      .plan_table  (plan_table),
      .count       (count_sb1),
      .log         (log_sb1),
      .scrub       (scrub_sb1)
  );

  pmt_sb2 u_sb2 (
      .clk        (clk),
      .reset      (reset),
      .cfg_memory (cfg_memory),
      .token      (sb2_token),
      .window_read(window_read),
      .fine       (fine),
      .done       (sb2_done),
      .delay_table(delay_table),
      .count      (count_sb2),
      .log        (log_sb2),
      .scrub      (scrub_sb2),
      .busy       (stage2_busy)
  );

  pmt_lpddr5_model #(
      .DATA_W (DRAM_DATA_W),
      .ADDR_W (DRAM_ADDR_W),
      .ID_W   (DRAM_ID_W),
      .LATENCY(80)
  ) u_dram (
      .clk    (clk),
      .aresetn(!reset),
      .awid   (awid),
      .awaddr (awaddr),
      .awlen  (awlen),
      .awsize (awsize),
      .awburst(awburst),
      .awvalid(awvalid),
      .awready(awready),
      .wdata  (wdata),
      .wstrb  (wstrb),
      .wlast  (wlast),
      .wvalid (wvalid),
      .wready (wready),
      .bid    (bid),
      .bresp  (bresp),
      .bvalid (bvalid),
      .bready (bready),
      .arid   (arid),
      .araddr (araddr),
      .arlen  (arlen),
      .arsize (arsize),
      .arburst(arburst),
      .arvalid(arvalid),
      .arready(arready),
      .rid    (rid),
      .rdata  (rdata),
      .rresp  (rresp),
      .rlast  (rlast),
      .rvalid (rvalid),
      .rready (rready)
  );

  // ---------------------------------------------------------------------------
  // Run settings
  // ---------------------------------------------------------------------------
  string  tables;
  int     fill_blocks = 1;
  int     settle_blocks = 0;
  int     measure_blocks = 4;
  int     stage2_blocks = 0;
  bit     fill_paced = 1'b0;
  bit     warm_start = 1'b1;
  bit     drain_fill = 1'b0;
  int     sink_stall = 4;
  int     scrub_interval = 64;
  int     first_block = 1024;
  int     progress = 1_000_000;

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------
  longint cycle;

  task automatic fail(input string reason);
    $display("TEST FAILED: %s", reason);
    $fatal(1, "%s", reason);
  endtask

  function automatic string percent(input longint part, input longint whole);
    if (whole == 0) return "n/a";
    return $sformatf("%0.1f%%", 100.0 * real'(part) / real'(whole));
  endfunction

  always @(posedge clk) begin
    if (reset) cycle <= 0;
    else cycle <= cycle + 1;
  end

  // ---------------------------------------------------------------------------
  // Table loading, one word per cycle into the bank not in use
  // ---------------------------------------------------------------------------
  assign plan_table.write_bank   = !current_bank;
  assign plan_table.active_bank  = current_bank;
  assign delay_table.write_bank  = !current_bank;
  assign delay_table.active_bank = current_bank;

  task automatic load_table(input string name, input string path);
    int          file;
    int          words;
    logic [15:0] address;
    logic [31:0] data;

    file = $fopen(path, "r");
    if (file == 0) fail($sformatf("cannot open %s", path));
    words = 0;
    while ($fscanf(
        file, "%h %h", address, data
    ) == 2) begin
      if (name == "plan") begin
        plan_table.write_valid   <= 1'b1;
        plan_table.write_address <= address;
        plan_table.write_data    <= data;
      end else begin
        delay_table.write_valid   <= 1'b1;
        delay_table.write_address <= address;
        delay_table.write_data    <= data;
      end
      words++;
      @(posedge clk);
    end
    $fclose(file);
    if (name == "plan") plan_table.write_valid <= 1'b0;
    else delay_table.write_valid <= 1'b0;
    repeat (4) @(posedge clk);

    if (name == "plan" && (plan_table.load_error || words < 3)) begin
      fail($sformatf("plan table load failed (cost %0d)", plan_table.plan_cost));
    end
    if (name == "delay" && (delay_table.load_error || words < 3)) begin
      fail($sformatf("delay table load failed (largest base + 15: %0d)", delay_table.plan_cost));
    end
    $display("[%0d] %s table loaded, %0d words, cost %0d", cycle, name, words,
             name == "plan" ? plan_table.plan_cost : delay_table.plan_cost);
  endtask

  // ---------------------------------------------------------------------------
  // Spectrum source and reorder pool model
  // ---------------------------------------------------------------------------
  typedef struct {
    int          beam;
    logic [31:0] seq;
    bit          epoch_start;
  } spectrum_t;

  spectrum_t        pool                  [$];
  bit               source_enable;
  bit               paced;
  int               pace;
  int               next_beam;
  logic      [31:0] next_seq;
  longint           generated;
  longint           dropped;
  longint           dropped_paced;
  int               pool_peak;
  int               pool_peak_paced;
  longint           rounds_generated;
  longint           window_start_spectrum;
  longint           window_end_spectrum;
  bit               window_open;
  bit               window_closed;
  longint           window_start_cycle;
  longint           window_end_cycle;
  longint           last_progress;
  longint           sb2_finished_rounds;

  function automatic void offer_spectrum();
    spectrum_t entry;
    entry.beam        = next_beam;
    entry.seq         = next_seq;
    entry.epoch_start = generated < NUM_BEAMS;
    generated++;

    if (pool.size() >= POOL_BUFFERS) begin
      dropped++;
      if (paced) dropped_paced++;
    end else begin
      pool.push_back(entry);
      if (pool.size() > pool_peak) pool_peak = pool.size();
      if (paced && pool.size() > pool_peak_paced) pool_peak_paced = pool.size();
    end

    if (next_beam == NUM_BEAMS - 1) begin
      next_beam = 0;
      next_seq  = next_seq + 1;
      if (next_seq[4:0] == 5'd0) rounds_generated++;
    end else begin
      next_beam++;
    end
  endfunction

  // The fill runs ahead of the pace but at most one round ahead of stage 2.
  // Stage 1 has little slack at full load, so a backlog left at the hand-over
  // drains only over many rounds unless the fill is drained first.
  always @(posedge clk) begin
    if (!reset && source_enable) begin
      // A drained fill hands over with nothing left in either stage
      if (!paced && rounds_generated >= longint'(fill_blocks) &&
          (!drain_fill || sb2_finished_rounds >= rounds_generated)) begin
        paced = 1'b1;
        pace  = PACE_PERIOD - PACE_STEP;
        $display("[%0d] fill done, %0d rounds generated, full-load pace from here", cycle,
                 rounds_generated);
      end
      if (paced) begin
        pace += PACE_STEP;
        if (pace >= PACE_PERIOD) begin
          pace -= PACE_PERIOD;
          if (generated == window_start_spectrum) begin
            window_open        = 1'b1;
            window_start_cycle = cycle;
          end
          if (stage2_blocks == 0 && generated == window_end_spectrum) begin
            window_closed    = 1'b1;
            window_end_cycle = cycle;
          end
          if (!window_closed) offer_spectrum();
        end
      end else if (pool.size() < 2 && rounds_generated <= sb2_finished_rounds + 1 &&
                   rounds_generated < longint'(fill_blocks)) begin
        offer_spectrum();
      end
    end
  end

  // Spectrum driver: 32 beats per spectrum, random samples, never the flag code
  int spectrum_beat;
  bit spectrum_active;

  function automatic logic [DRAM_DATA_W-1:0] random_beat();
    logic [DRAM_DATA_W-1:0] beat;
    for (int i = 0; i < DRAM_DATA_W / 8; i++) begin
      beat[8*i+:8] = 8'($urandom_range(254) - 127);
    end
    return beat;
  endfunction

  always @(posedge clk) begin
    if (reset) begin
      spectrum.valid <= 1'b0;
      spectrum_active = 1'b0;
      spectrum_beat   = 0;
    end else begin
      if (spectrum.valid && spectrum.ready) begin
        spectrum_beat++;
        if (spectrum_beat == SPECTRUM_BEATS) begin
          spectrum_active = 1'b0;
          void'(pool.pop_front());
        end
      end
      if (!spectrum_active && pool.size() > 0) begin
        spectrum_active = 1'b1;
        spectrum_beat   = 0;
        spectrum.beam        <= beam_t'(pool[0].beam);
        spectrum.seq         <= pool[0].seq;
        spectrum.epoch_start <= pool[0].epoch_start;
        spectrum.bank        <= current_bank;
        spectrum.invalid     <= 1'b0;
      end
      if (spectrum_active && !(spectrum.valid && !spectrum.ready)) begin
        spectrum.data <= random_beat();
        spectrum.last <= spectrum_beat == SPECTRUM_BEATS - 1;
      end
      spectrum.valid <= spectrum_active;
    end
  end

  // ---------------------------------------------------------------------------
  // Fine-sample sink with short random backpressure
  // ---------------------------------------------------------------------------
  int sink_hold;

  always @(posedge clk) begin
    if (reset) begin
      fine.ready <= 1'b0;
      sink_hold = 0;
    end else begin
      if (sink_hold > 0) begin
        sink_hold--;
      end else if ($urandom_range(999) < sink_stall) begin
        sink_hold = 1 + $urandom_range(3);
      end
      fine.ready <= sink_hold == 0;
    end
  end

  // Fine-sample order per beam-block
  int fine_beam;
  int fine_count;
  longint blocks_finished;
  longint finished_per_beam[NUM_BEAMS];

  always @(posedge clk) begin
    if (reset) begin
      fine_count = 0;
    end else if (fine.valid && fine.ready) begin
      if (fine_count == 0) begin
        if (!fine.first) fail("fine sample without first at the start of a beam-block");
        fine_beam = int'(fine.beam);
      end else if (int'(fine.beam) != fine_beam) begin
        fail("beam changed inside a beam-block");
      end
      if (int'(fine.trial) != fine_count / BLOCK_SPECTRA ||
          int'(fine.sample) != fine_count % BLOCK_SPECTRA) begin
        fail($sformatf(
             "fine sample out of order: trial %0d sample %0d at position %0d",
             fine.trial,
             fine.sample,
             fine_count
             ));
      end
      fine_count++;
      if (fine.last != (fine_count == NUM_FINE_TRIALS * BLOCK_SPECTRA)) begin
        fail("last misplaced on the fine-sample stream");
      end
      if (fine.last) begin
        fine_count = 0;
        blocks_finished++;
        finished_per_beam[fine_beam]++;
        last_progress = cycle;
        if (blocks_finished % NUM_BEAMS == 0) sb2_finished_rounds++;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Side ports: logs, scrub pacing, counters
  // ---------------------------------------------------------------------------
  assign log_mem.ready = 1'b1;
  assign log_sb1.ready = 1'b1;
  assign log_sb2.ready = 1'b1;

  logic scrub_tick;
  assign scrub_sb1.tick = scrub_tick;
  assign scrub_sb2.tick = scrub_tick;

  always @(posedge clk) begin
    if (reset) scrub_tick <= 1'b0;
    else scrub_tick <= scrub_interval > 0 && cycle % longint'(scrub_interval) == 0;
  end

  longint mem_counts       [MEM_COUNTERS];
  longint sb1_counts       [ SB_COUNTERS];
  longint sb2_counts       [ SB_COUNTERS];
  longint mem_window_counts[MEM_COUNTERS];
  longint sb1_window_counts[ SB_COUNTERS];
  longint sb2_window_counts[ SB_COUNTERS];
  int     logs_shown;

  task automatic show_log(input string unit, input log_event_t entry);
    if (logs_shown < 20) begin
      $display("[%0d] log %s code %0d beam %0d info 0x%08h", cycle, unit, entry.code, entry.beam,
               entry.info);
    end
    logs_shown++;
  endtask

  always @(posedge clk) begin
    if (!reset) begin
      if (count_mem.valid) begin
        mem_counts[count_mem.counter]++;
        if (window_open && !window_closed) mem_window_counts[count_mem.counter]++;
      end
      if (count_sb1.valid) begin
        sb1_counts[count_sb1.counter]++;
        if (window_open && !window_closed) sb1_window_counts[count_sb1.counter]++;
      end
      if (count_sb2.valid) begin
        sb2_counts[count_sb2.counter]++;
        if (window_open && !window_closed) sb2_window_counts[count_sb2.counter]++;
      end
      if (log_mem.valid) show_log("mem", log_mem.event_entry);
      if (log_sb1.valid) show_log("sb1", log_sb1.event_entry);
      if (log_sb2.valid) show_log("sb2", log_sb2.event_entry);
    end
  end

  // ---------------------------------------------------------------------------
  // Warm start
  // ---------------------------------------------------------------------------
  // Reads before the first valid block of an epoch are answered without DRAM,
  // so a cold start reaches the steady DRAM load only after 64 blocks of every
  // beam. With a warm start the first valid sequence and block latched at the
  // epoch grant are moved far back, so every tile and window read goes to DRAM
  // from the first block. The data read is power-up content and the groups
  // come out invalid, which does not change the timing of either stage.
  localparam int WARM_BACK_BLOCKS = 1000;

  always @(posedge clk) begin
    if (!reset && warm_start) begin
      if (sb1_token.valid && sb1_token.ready && sb1_token.token.epoch_start) begin
        automatic int          beam = int'(sb1_token.token.beam);
        automatic logic [31:0] first = {sb1_token.token.block - block_t'(WARM_BACK_BLOCKS), 5'd0};
        @(negedge clk);
        u_mem.grant1_first_seq[beam] = first;
      end
    end
  end

  always @(posedge clk) begin
    if (!reset && warm_start) begin
      if (sb2_token.valid && sb2_token.ready && sb2_token.token.epoch_start) begin
        automatic int     beam = int'(sb2_token.token.beam);
        automatic block_t first = sb2_token.token.block - block_t'(WARM_BACK_BLOCKS);
        @(negedge clk);
        u_mem.grant2_first_block[beam] = first;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Measurement over the window
  // ---------------------------------------------------------------------------
  // Stage occupancy counts cycles with at least one beam-block inside the
  // stage: from its token to its done token (stage 1) or its last fine sample
  // (stage 2). The busy port counts only cycles in which the lanes add.
  int     stage1_inside;
  int     stage2_inside;
  longint stage1_start              [$];
  longint stage2_start              [$];
  longint stage2_first_wait         [$];

  longint window_cycles;
  longint busy_cycles;
  longint stage1_occupied;
  longint stage2_occupied;
  longint stage2_sink_stall;
  longint stage2_idle_inside;
  longint stage2_idle_runs;
  longint stage2_idle_longest;
  longint stage2_idle_run;
  longint stage1_block_cycles;
  longint stage1_block_longest;
  longint stage1_blocks;
  longint stage2_block_cycles;
  longint stage2_block_longest;
  longint stage2_blocks_done;
  longint stage2_first_busy;
  longint stage2_first_busy_longest;
  longint window_fine_invalid;
  longint window_blocks;

  // Window read channel
  longint window_requests;
  longint window_beats;
  longint window_request_blocked;
  longint window_outstanding_sum;
  int     window_outstanding;
  int     window_outstanding_peak;
  longint window_request_time       [$];
  bit     window_request_answered;
  longint window_latency_sum;
  longint window_latency_longest;
  longint window_latency_count;
  longint tile_requests;
  longint tile_request_blocked;
  longint series_beats;
  longint series_held;
  longint stage1_first_write_wait   [$];
  longint stage1_first_write;
  longint stage1_first_write_count;
  bit     stage1_writing;

  // DRAM port
  longint read_beats_by_id          [4];
  longint read_bursts_by_id         [4];
  longint write_beats_total;
  longint read_data_stalled;

  bit     in_window;
  assign in_window = window_open && !window_closed;

  always @(posedge clk) begin
    if (!reset) begin
      // stage 1 blocks
      if (sb1_token.valid && sb1_token.ready) begin
        stage1_inside++;
        stage1_start.push_back(cycle);
        stage1_first_write_wait.push_back(cycle);
      end
      if (series_write.valid && series_write.ready && stage1_first_write_wait.size() > 0 &&
          !stage1_writing) begin
        stage1_writing = 1'b1;
        if (in_window) begin
          stage1_first_write += cycle - stage1_first_write_wait[0];
          stage1_first_write_count++;
        end
      end
      if (sb1_done.valid && sb1_done.ready) begin
        longint took;
        void'(stage1_first_write_wait.pop_front());
        stage1_writing = 1'b0;
        stage1_inside--;
        took = cycle - stage1_start.pop_front();
        if (in_window) begin
          stage1_blocks++;
          stage1_block_cycles += took;
          if (took > stage1_block_longest) stage1_block_longest = took;
        end
      end

      // stage 2 blocks
      if (sb2_token.valid && sb2_token.ready) begin
        stage2_inside++;
        stage2_start.push_back(cycle);
        stage2_first_wait.push_back(cycle);
      end
      if (fine.valid && fine.ready && fine.first) begin
        longint wait_cycles;
        wait_cycles = cycle - stage2_first_wait.pop_front();
        if (in_window) begin
          stage2_first_busy += wait_cycles;
          if (wait_cycles > stage2_first_busy_longest) stage2_first_busy_longest = wait_cycles;
        end
      end
      if (fine.valid && fine.ready && fine.last) begin
        longint took;
        stage2_inside--;
        took = cycle - stage2_start.pop_front();
        if (in_window) begin
          stage2_blocks_done++;
          stage2_block_cycles += took;
          if (took > stage2_block_longest) stage2_block_longest = took;
        end
      end

      if (in_window) begin
        window_cycles++;
        if (stage2_busy) busy_cycles++;
        if (stage1_inside > 0) stage1_occupied++;
        if (stage2_inside > 0) stage2_occupied++;
        if (stage2_inside > 0 && !stage2_busy) begin
          if (fine.valid && !fine.ready) stage2_sink_stall++;
          else stage2_idle_inside++;
          stage2_idle_run++;
        end else begin
          if (stage2_idle_run > 0) stage2_idle_runs++;
          if (stage2_idle_run > stage2_idle_longest) stage2_idle_longest = stage2_idle_run;
          stage2_idle_run = 0;
        end
        if (fine.valid && fine.ready && fine.value.invalid) window_fine_invalid++;
        if (fine.valid && fine.ready && fine.last) begin
          window_blocks++;
          if (stage2_blocks > 0 && window_blocks == longint'(stage2_blocks)) begin
            window_closed    = 1'b1;
            window_end_cycle = cycle;
          end
        end
      end

      // window reads
      if (window_read.req_valid && window_read.req_ready) begin
        window_outstanding++;
        window_request_time.push_back(cycle);
        if (in_window) begin
          window_requests++;
          window_beats += longint'(window_read.req_beats);
        end
      end
      if (window_read.rsp_valid) begin
        if (!window_request_answered) begin
          longint latency;
          latency = cycle - window_request_time[0];
          window_request_answered = 1'b1;
          if (in_window) begin
            window_latency_sum += latency;
            window_latency_count++;
            if (latency > window_latency_longest) window_latency_longest = latency;
          end
        end
        if (window_read.rsp_last) begin
          window_outstanding--;
          void'(window_request_time.pop_front());
          window_request_answered = 1'b0;
        end
      end
      if (window_outstanding > window_outstanding_peak)
        window_outstanding_peak = window_outstanding;
      if (in_window) begin
        window_outstanding_sum += longint'(window_outstanding);
        if (window_read.req_valid && !window_read.req_ready) window_request_blocked++;
        if (tile_read.req_valid && tile_read.req_ready) tile_requests++;
        if (tile_read.req_valid && !tile_read.req_ready) tile_request_blocked++;
        if (series_write.valid && series_write.ready) series_beats++;
        if (series_write.valid && !series_write.ready) series_held++;
        if (rvalid && rready) read_beats_by_id[rid]++;
        if (rvalid && !rready) read_data_stalled++;
        if (arvalid && arready) read_bursts_by_id[arid]++;
        if (wvalid && wready) write_beats_total++;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Report
  // ---------------------------------------------------------------------------
  task automatic report();
    real   span;
    real   busy_share;
    real   occupied_share;
    real   stage1_share;
    real   block_cycles;
    bit    pass;
    string basis;
    string basis_name;
    string reasons;

    // Over a window of whole rounds the span is the elapsed time. When only
    // a few stage-2 beam-blocks fit, it is their share of the full-load pace.
    block_cycles = real'(BLOCK_SPECTRA * PACE_PERIOD) / real'(PACE_STEP);
    if (stage2_blocks > 0) begin
      span       = real'(window_blocks) * block_cycles;
      basis      = $sformatf("%0d stage-2 beam-blocks x %0.1f cycles", window_blocks, block_cycles);
      basis_name = "per_block";
    end else begin
      span = real'(window_cycles);
      basis = $sformatf("%0d elapsed cycles, %0d rounds of input", window_cycles, measure_blocks);
      basis_name = "elapsed";
    end
    if (span <= 0.0) span = 1.0;
    busy_share     = 100.0 * real'(busy_cycles) / span;
    occupied_share = 100.0 * real'(stage2_occupied) / span;
    stage1_share   = 100.0 * real'(stage1_occupied) / span;

    $display("window: cycles %0d to %0d, basis %s", window_start_cycle, window_end_cycle, basis);
    $display("stage 2: busy %0d cycles, occupied %0d, %0d beam-blocks finished in the window",
             busy_cycles, stage2_occupied, window_blocks);
    $display(
        "stage 2: per beam-block %0d cycles mean, %0d longest (target %0.0f); token to first fine sample %0d mean, %0d longest",
        stage2_blocks_done > 0 ? stage2_block_cycles / stage2_blocks_done : 0, stage2_block_longest,
        0.7 * block_cycles, stage2_blocks_done > 0 ? stage2_first_busy / stage2_blocks_done : 0,
        stage2_first_busy_longest);
    $display(
        "stage 2: not adding inside a block %0d cycles in %0d runs (longest %0d), of which sink backpressure %0d",
        stage2_idle_inside + stage2_sink_stall, stage2_idle_runs, stage2_idle_longest,
        stage2_sink_stall);
    $display(
        "stage 1: occupied %0.1f%%, per beam-block %0d cycles mean, %0d longest, overruns %0d (whole run %0d)",
        stage1_share, stage1_blocks > 0 ? stage1_block_cycles / stage1_blocks : 0,
        stage1_block_longest, sb1_window_counts[SB_OVERRUNS], sb1_counts[SB_OVERRUNS]);
    $display(
        "window reads: %0d requests, %0d beats, first beat after %0d cycles mean %0d longest, outstanding %0.1f mean %0d peak, request held %s of cycles",
        window_requests, window_beats,
        window_latency_count > 0 ? window_latency_sum / window_latency_count : 0,
        window_latency_longest,
        window_cycles > 0 ? real'(window_outstanding_sum) / real'(window_cycles) : 0.0,
        window_outstanding_peak, percent(window_request_blocked, window_cycles));
    $display(
        "stage 1: token to first series write %0d mean; tile reads %0d requests, request held %s of cycles; series writes %0d beats, held %0d cycles",
        stage1_first_write_count > 0 ? stage1_first_write / stage1_first_write_count : 0,
        tile_requests, percent(tile_request_blocked, window_cycles), series_beats, series_held);
    $display(
        "dram: read beats id2 %0d id3 %0d (%s of cycles), bursts id2 %0d id3 %0d, write beats %0d (%s), rvalid held %0d",
        read_beats_by_id[2], read_beats_by_id[3], percent(
        read_beats_by_id[2] + read_beats_by_id[3], window_cycles), read_bursts_by_id[2],
        read_bursts_by_id[3], write_beats_total, percent(write_beats_total, window_cycles),
        read_data_stalled);
    $display(
        "window counters: mem flagged %0d guard %0d bad slot %0d read error %0d tile guard %0d; sb2 invalid groups %0d; invalid fine samples %0d",
        mem_window_counts[MEM_WINDOW_FLAGGED], mem_window_counts[MEM_WINDOW_GUARD],
        mem_window_counts[MEM_WINDOW_BAD_SLOT], mem_window_counts[MEM_WINDOW_READ_ERROR],
        mem_window_counts[MEM_TILE_GUARD], sb2_window_counts[SB_INVALID_UNITS],
        window_fine_invalid);
    $display(
        "spectra: %0d generated, %0d dropped (%0d at full pace), pool peak %0d of %0d (%0d at full pace)",
        generated, dropped, dropped_paced, pool_peak, POOL_BUFFERS, pool_peak_paced);

    $display(
        "THROUGHPUT stage2_busy=%0.1f%% stage2_occupied=%0.1f%% stage1_occupied=%0.1f%% dropped=%0d pool_peak=%0d/%0d blocks=%0d basis=%s",
        busy_share, occupied_share, stage1_share, dropped, pool_peak_paced, POOL_BUFFERS,
        window_blocks, basis_name);

    pass    = 1'b1;
    reasons = "";
    if (dropped != 0) begin
      pass    = 1'b0;
      reasons = {reasons, $sformatf("%0d spectra dropped; ", dropped)};
    end
    if (busy_share >= 0.1 * real'(TARGET_PERMILLE)) begin
      pass    = 1'b0;
      reasons = {reasons, $sformatf("stage-2 busy %0.1f%% not under 70%%; ", busy_share)};
    end
    if (occupied_share >= 0.1 * real'(TARGET_PERMILLE)) begin
      pass    = 1'b0;
      reasons = {reasons, $sformatf("stage-2 occupied %0.1f%% not under 70%%; ", occupied_share)};
    end
    if (stage2_blocks == 0 && window_blocks < longint'(measure_blocks * NUM_BEAMS)) begin
      pass = 1'b0;
      reasons = {
        reasons, $sformatf("only %0d beam-blocks finished in the window; ", window_blocks)
      };
    end
    if (fatal_error) begin
      pass    = 1'b0;
      reasons = {reasons, "pmt_mem fatal error; "};
    end
    if (pass) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      fail(reasons);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  initial begin
    if (!$value$plusargs("tables=%s", tables)) tables = "build/test/perf_throughput";
    void'($value$plusargs("fill_blocks=%d", fill_blocks));
    void'($value$plusargs("settle_blocks=%d", settle_blocks));
    void'($value$plusargs("measure_blocks=%d", measure_blocks));
    void'($value$plusargs("sink_stall=%d", sink_stall));
    void'($value$plusargs("scrub_interval=%d", scrub_interval));
    void'($value$plusargs("progress=%d", progress));
    void'($value$plusargs("stage2_blocks=%d", stage2_blocks));
    void'($value$plusargs("warm_start=%d", warm_start));
    if ($test$plusargs("fill_paced")) fill_paced = 1'b1;
    if ($test$plusargs("drain_fill")) drain_fill = 1'b1;

    cfg_memory = '0;
    cfg_memory.input_ring_base = 40'h00_0000_0000;
    cfg_memory.subband_ring_base = 40'h00_1000_0000;
    cfg_memory.subband_ring_blocks = 8'(SUBBAND_RING_BLOCKS);
    cfg_memory.max_delay_blocks = 8'(MAX_DELAY_BLOCKS);
    cfg_memory.response_timeout = 16'd20000;

    current_bank = 1'b0;
    plan_table.write_valid = 1'b0;
    plan_table.write_address = '0;
    plan_table.write_data = '0;
    delay_table.write_valid = 1'b0;
    delay_table.write_address = '0;
    delay_table.write_data = '0;
    spectrum.beam = '0;
    spectrum.seq = '0;
    spectrum.epoch_start = 1'b0;
    spectrum.bank = 1'b0;
    spectrum.last = 1'b0;
    spectrum.invalid = 1'b0;
    spectrum.data = '0;

    source_enable = 1'b0;
    paced = fill_paced;
    next_beam = 0;
    next_seq = 32'(first_block * BLOCK_SPECTRA);
    window_start_spectrum = longint'(fill_blocks + settle_blocks) * ROUND_SPECTRA;
    window_end_spectrum = window_start_spectrum + longint'(measure_blocks) * ROUND_SPECTRA;
    if (fill_paced) begin
      window_start_spectrum = window_start_spectrum - longint'(settle_blocks) * ROUND_SPECTRA;
      window_end_spectrum   = window_end_spectrum - longint'(settle_blocks) * ROUND_SPECTRA;
    end

    reset = 1'b1;
    repeat (10) @(posedge clk);
    reset <= 1'b0;

    // Both units sweep their RAMs after reset and reject loads meanwhile
    repeat (INIT_CYCLES) @(posedge clk);
    fork
      load_table("plan", {tables, "/plan.txt"});
      load_table("delay", {tables, "/delay.txt"});
    join
    current_bank <= 1'b1;
    @(posedge clk);

    $display("[%0d] source on: %0d fill rounds%s, %0d settle, %0d measured, %0d spectra per round",
             cycle, fill_blocks, fill_paced ? " at full pace" : " ahead of the pace",
             settle_blocks, measure_blocks, ROUND_SPECTRA);
    source_enable = 1'b1;
    last_progress = cycle;

    while (!window_closed) begin
      @(posedge clk);
      if (fatal_error) fail("pmt_mem fatal error");
      if (cycle - last_progress > STALL_LIMIT) begin
        fail($sformatf(
             "no beam-block finished by stage 2 for %0d cycles (%0d finished)",
             STALL_LIMIT,
             blocks_finished
             ));
      end
      if (cycle % longint'(progress) == 0) begin
        $display("[%0d] %0d rounds generated, %0d beam-blocks through stage 2, pool %0d", cycle,
                 rounds_generated, blocks_finished, pool.size());
      end
    end
    report();
  end

endmodule
