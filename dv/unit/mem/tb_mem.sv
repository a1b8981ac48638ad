// =============================================================================
// tb_mem.sv : ring manager against client stubs and the LPDDR5 model
// =============================================================================
`timescale 1ns / 1ps

module tb_mem;
  import pmt_pkg::*;
  import pmt_mem_pkg::*;

  // ---------------------------------------------------------------------------
  // Test settings
  // ---------------------------------------------------------------------------
  localparam int TILE_HISTORY = 40;
  localparam int TRIALS_USED = 2;
  // Trial 12 puts a 4 KB page inside its ring at K = 5
  localparam int TRIAL_LIST[TRIALS_USED] = '{0, 12};
  localparam int LATE_BEAM = 1;
  localparam int LATE_OFFSET = 5;
  localparam int FAULT_SLVERR = 1;
  localparam int FAULT_DECERR = 2;
  localparam int FAULT_DROP = 3;
  localparam int FAULT_LATE = 4;
  localparam int WATCHDOG = 2_000_000;
  localparam logic [DRAM_ADDR_W-1:0] INPUT_BASE = 40'h00_1000_0000;
  localparam logic [DRAM_ADDR_W-1:0] SUBBAND_BASE = 40'h00_2000_0000;

  typedef struct {
    bit                     lenient;
    bit                     invalid;
    logic [DRAM_DATA_W-1:0] data;
    bit                     last;
    logic [7:0]             tag;
  } beat_expect_t;

  logic        clk = 1'b0;
  logic        reset;
  cfg_memory_t cfg_memory;
  string       scenario;
  int          blocks;
  int          start_block;
  longint      traffic_limit;
  int          ring_blocks;
  int          max_delay;
  int          effective_delay;
  int          errors;
  longint      cycle;
  bit          lenient_reads;
  bit          probes;

  always #1.25 clk = ~clk;

  // ---------------------------------------------------------------------------
  // Interfaces and DUT
  // ---------------------------------------------------------------------------
  pmt_spectrum_if spectrum ();
  pmt_token_if sb1_token ();
  pmt_token_if sb1_done ();
  pmt_token_if sb2_token ();
  pmt_token_if sb2_done ();
  pmt_tile_read_if tile_read ();
  pmt_series_write_if series_write ();
  pmt_window_read_if window_read ();
  pmt_count_if count ();
  pmt_log_if log ();

  logic [  1:0] awid;
  logic [ 39:0] awaddr;
  logic [  7:0] awlen;
  logic [  2:0] awsize;
  logic [  1:0] awburst;
  logic         awvalid;
  logic         awready;
  logic [255:0] wdata;
  logic [ 31:0] wstrb;
  logic         wlast;
  logic         wvalid;
  logic         wready;
  logic [  1:0] bid;
  logic [  1:0] bresp;
  logic         bvalid;
  logic         bready;
  logic [  1:0] arid;
  logic [ 39:0] araddr;
  logic [  7:0] arlen;
  logic [  2:0] arsize;
  logic [  1:0] arburst;
  logic         arvalid;
  logic         arready;
  logic [  1:0] rid;
  logic [255:0] rdata;
  logic [  1:0] rresp;
  logic         rlast;
  logic         rvalid;
  logic         rready;
  logic         fatal_error;

  pmt_mem u_dut (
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
      .count             (count),
      .log               (log),
      .fatal_error       (fatal_error)
  );

  pmt_lpddr5_model #(
      .DATA_W       (256),
      .ADDR_W       (40),
      .ID_W         (2),
      .LATENCY      (80),
      .WRITE_LATENCY(40)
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
  // Data patterns and the reference view of the rings
  // ---------------------------------------------------------------------------
  bit   bad_input  [longint];
  bit   bad_series [longint];
  int   epoch_block[NUM_BEAMS];
  seq_t epoch_seq  [NUM_BEAMS];

  // Completed blocks in the order their tokens must come, and the epochs the
  // readers have reached
  typedef struct {
    longint block;
    bit     epoch;
    seq_t   first;
  } block_record_t;

  block_record_t completed1      [NUM_BEAMS] [$];
  block_record_t completed2      [NUM_BEAMS] [$];
  seq_t          reader1_first   [NUM_BEAMS];
  longint        reader2_first   [NUM_BEAMS];
  int            blocks_expected;
  bit            spectra_done;

  // Sequence jumps, where at global index jump_at the beam moves on to jump_seq
  longint        jump_at         [NUM_BEAMS];
  seq_t          jump_seq        [NUM_BEAMS];
  bit            jump_epoch      [NUM_BEAMS];

  function automatic longint key(input int beam, input longint block);
    return longint'(beam) * 64'h1_0000_0000 + block;
  endfunction

  function automatic logic [7:0] hash8(input longint value);
    longint unsigned z;
    z = value * 64'h9E37_79B9_7F4A_7C15;
    z = z ^ (z >> 29);
    z = z * 64'hBF58_476D_1CE4_E5B9;
    return z[39:32];
  endfunction

  function automatic logic [7:0] spectrum_byte(input int beam, input seq_t seq, input int channel);
    return hash8((longint'(beam) << 48) ^ (longint'(seq) << 12) ^ longint'(channel));
  endfunction

  function automatic logic [15:0] series_sample(input int beam, input int subband, input int trial,
                                                input longint block, input int sample);
    longint value;
    value = (longint'(beam) << 56) ^ (longint'(subband) << 48) ^ (longint'(trial) << 40) ^
            (block << 8) ^ longint'(sample);
    return {hash8(value), hash8(value + 64'h55)};
  endfunction

  function automatic logic [255:0] spectrum_beat(input int beam, input seq_t seq, input int beat);
    logic [255:0] value;
    for (int byte_index = 0; byte_index < 32; byte_index++) begin
      value[byte_index*8+:8] = spectrum_byte(beam, seq, beat * 32 + byte_index);
    end
    return value;
  endfunction

  function automatic logic [255:0] series_beat(input int beam, input int subband, input int trial,
                                               input longint block, input int half);
    logic [255:0] value;
    for (int sample = 0; sample < 16; sample ++) begin
      value[sample*16+:16] = series_sample(beam, subband, trial, block, half * 16 + sample);
    end
    return value;
  endfunction

  // ---------------------------------------------------------------------------
  // Counters and log
  // ---------------------------------------------------------------------------
  int counts[64];
  int log_codes[64];
  logic [31:0] last_log_info[64];
  logic [3:0] log_responses[64];

  assign log.ready = 1'b1;

  // Progress line for long runs
  always @(posedge clk) begin
    if (cycle % 100000 == 0 && cycle != 0) begin
      $display("cycle %0d: spectra %0d, stage-1 blocks %0d, stage-2 blocks %0d", cycle,
               spectra_sent, stage1_blocks, stage2_blocks);
      $fflush();
    end
  end

  always @(posedge clk) begin
    if (!reset) begin
      cycle++;
      if (count.valid) counts[count.counter]++;
      if (log.valid) begin
        if (log.event_entry.unit != UNIT_MEM) begin
          $display("TEST FAILED: log unit %0d", log.event_entry.unit);
          errors++;
        end
        log_codes[log.event_entry.code]++;
        last_log_info[log.event_entry.code] = log.event_entry.info;
        log_responses[log.event_entry.code][log.event_entry.info[31:30]] = 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Power-up contents are never read
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    if (!reset && arvalid && arready) begin
      for (int beat = 0; beat <= int'(arlen); beat++) begin
        if (!u_dram.written(araddr + 40'(beat * 32))) begin
          $display("TEST FAILED: read of unwritten address 0x%h (id %0d)", araddr + 40'(beat * 32),
                   arid);
          errors++;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Spectrum source
  // ---------------------------------------------------------------------------
  int spectra_sent;
  int invalid_spectrum_index;
  int input_fault_index;

  task automatic send_spectrum(input int beam, input seq_t seq, input bit epoch, input bit invalid);
    for (int beat = 0; beat < SPECTRUM_BEATS; beat++) begin
      spectrum.valid       <= 1'b1;
      spectrum.beam        <= beam_t'(beam);
      spectrum.seq         <= seq;
      spectrum.epoch_start <= epoch;
      spectrum.bank        <= 1'b0;
      spectrum.last        <= beat == SPECTRUM_BEATS - 1;
      spectrum.invalid     <= invalid && beat == SPECTRUM_BEATS - 1;
      spectrum.data        <= spectrum_beat(beam, seq, beat);
      do @(posedge clk); while (!spectrum.ready);
    end
  endtask

  task automatic run_spectra();
    bit   block_epoch[NUM_BEAMS];
    seq_t block_first[NUM_BEAMS];
    for (
        longint index = longint'(start_block) * 32;
        index < longint'(start_block + blocks) * 32;
        index++
    ) begin
      for (int beam = 0; beam < NUM_BEAMS; beam++) begin
        seq_t   seq;
        longint block;
        bit     invalid;
        bit     epoch_flag;
        bit     new_epoch;
        seq = seq_t'(index);
        if (jump_at[beam] >= 0 && index >= jump_at[beam]) begin
          seq = seq_t'(longint'(jump_seq[beam]) + index - jump_at[beam]);
        end
        if (signed'(seq - epoch_seq[beam]) < 0) continue;
        block      = longint'(seq >> 5);
        epoch_flag = seq == epoch_seq[beam] || (index == jump_at[beam] && jump_epoch[beam]);
        new_epoch  = seq == epoch_seq[beam] || index == jump_at[beam];
        if (new_epoch) begin
          block_epoch[beam] = 1'b1;
          block_first[beam] = seq;
        end else if (seq[4:0] == 5'd0) begin
          block_epoch[beam] = 1'b0;
        end
        invalid = spectra_sent == invalid_spectrum_index;
        if (invalid || spectra_sent == input_fault_index) begin
          bad_input[key(beam, block)] = 1'b1;
        end
        send_spectrum(beam, seq, epoch_flag, invalid);
        spectra_sent++;
        if (seq[4:0] == 5'd31) begin
          block_record_t record;
          record.block = block;
          record.epoch = block_epoch[beam];
          record.first = block_first[beam];
          completed1[beam].push_back(record);
          completed2[beam].push_back(record);
          blocks_expected++;
        end
      end
    end
    spectrum.valid <= 1'b0;
    spectra_done = 1'b1;
  endtask

  // ---------------------------------------------------------------------------
  // Stage-1 stub
  // ---------------------------------------------------------------------------
  beat_expect_t tile_expect[$];
  int tile_requests;
  int tile_flagged;
  int tile_guard;
  int tile_bad;
  int tile_cut;
  int tile_dram_valid;
  int series_sent;
  int series_fault_index;
  int stage1_blocks;

  task automatic expect_tile(input int beam, input seq_t seq, input int tile, input longint token);
    longint block;
    bit     guard;
    bit     flagged;
    bit     bad;
    block   = longint'(seq >> 5);
    guard   = block > token || token - block > INPUT_HISTORY_BLOCKS;
    flagged = !guard && signed'(seq - reader1_first[beam]) < 0;
    bad     = !guard && !flagged && bad_input.exists(key(beam, block));
    tile_requests++;
    if (guard) tile_guard++;
    if (flagged) tile_flagged++;
    if (bad) tile_bad++;
    for (int beat = 0; beat < 4; beat++) begin
      beat_expect_t item;
      item.lenient = lenient_reads && !guard && !flagged && !bad;
      item.invalid = guard || bad;
      item.last    = beat == 3;
      item.tag     = '0;
      if (guard || flagged || bad) begin
        item.data = {32{8'h80}};
      end else begin
        item.data = spectrum_beat(beam, seq, tile * 4 + beat);
      end
      tile_expect.push_back(item);
    end
  endtask

  task automatic tile_request(input int beam, input seq_t seq, input int tile, input longint token);
    expect_tile(beam, seq, tile, token);
    tile_read.req_valid <= 1'b1;
    tile_read.req_beam  <= beam_t'(beam);
    tile_read.req_seq   <= seq;
    tile_read.req_tile  <= tile;
    do @(posedge clk); while (!tile_read.req_ready);
  endtask

  bit tile_beat_bad;

  always @(posedge clk) begin
    if (!reset && tile_read.rsp_valid) begin
      beat_expect_t item;
      if (tile_expect.size() == 0) begin
        $display("TEST FAILED: tile response without request");
        errors++;
      end else begin
        item = tile_expect.pop_front();
        if (item.lenient && tile_read.rsp_invalid) begin
          if (tile_read.rsp_data != {32{8'h80}}) begin
            $display("TEST FAILED: cut tile beat carries data");
            errors++;
          end
          tile_beat_bad = 1'b1;
        end else if (tile_read.rsp_invalid != item.invalid || tile_read.rsp_data != item.data) begin
          $display("TEST FAILED: tile beat invalid %0b data %h, expected %0b %h",
                   tile_read.rsp_invalid, tile_read.rsp_data[63:0], item.invalid, item.data[63:0]);
          errors++;
        end
        if (tile_read.rsp_last != item.last) begin
          $display("TEST FAILED: tile rsp_last");
          errors++;
        end
        if (item.last) begin
          if (tile_beat_bad) tile_cut++;
          else if (item.lenient) tile_dram_valid++;
          tile_beat_bad = 1'b0;
        end
      end
    end
  end

  task automatic run_stage1();
    forever begin
      block_token_t token;
      sb1_token.ready <= 1'b1;
      do @(posedge clk); while (!sb1_token.valid);
      token = sb1_token.token;
      sb1_token.ready <= 1'b0;
      if (completed1[token.beam].size() == 0 ||
          longint'(token.block) != completed1[token.beam][0].block ||
          token.epoch_start != completed1[token.beam][0].epoch) begin
        $display("TEST FAILED: stage-1 token beam %0d block %0d epoch %0b", token.beam,
                 token.block, token.epoch_start);
        errors++;
      end else begin
        if (token.epoch_start) reader1_first[token.beam] = completed1[token.beam][0].first;
        void'(completed1[token.beam].pop_front());
      end

      // Tiles with history, then guard probes
      for (int tile = 0; tile < TILES; tile++) begin
        for (int sample = -TILE_HISTORY; sample < 32; sample ++) begin
          tile_request(token.beam, seq_t'(longint'(token.block) * 32 + sample), tile, token.block);
        end
      end
      if (probes) begin
        tile_request(token.beam, seq_t'((longint'(token.block) - 6) * 32 + 3), 0, token.block);
        tile_request(token.beam, seq_t'((longint'(token.block) + 1) * 32), 1, token.block);
      end
      tile_read.req_valid <= 1'b0;
      while (tile_expect.size() != 0) @(posedge clk);

      // Coarse series of the block
      for (int subband = 0; subband < NUM_SUBBANDS; subband++) begin
        for (int trial_index = 0; trial_index < TRIALS_USED; trial_index++) begin
          int trial;
          trial = TRIAL_LIST[trial_index];
          if (series_sent == series_fault_index) begin
            bad_series[key(token.beam, token.block)] = 1'b1;
          end
          for (int half = 0; half < 2; half++) begin
            series_write.valid   <= 1'b1;
            series_write.beam    <= token.beam;
            series_write.block   <= token.block;
            series_write.subband <= subband_t'(subband);
            series_write.trial   <= coarse_trial_t'(trial);
            series_write.last    <= half == 1;
            series_write.data    <= series_beat(token.beam, subband, trial, token.block, half);
            do @(posedge clk); while (!series_write.ready);
          end
          series_sent++;
        end
      end
      series_write.valid <= 1'b0;

      sb1_done.valid <= 1'b1;
      sb1_done.token <= token;
      do @(posedge clk); while (!sb1_done.ready);
      sb1_done.valid <= 1'b0;
      stage1_blocks++;
    end
  endtask

  // ---------------------------------------------------------------------------
  // Stage-2 stub
  // ---------------------------------------------------------------------------
  beat_expect_t window_expect[$];
  int window_requests;
  int window_flagged;
  int window_guard;
  int window_bad;
  int window_cut;
  int window_dram_valid;
  int window_crossings;
  int stage2_blocks;

  function automatic int slot_of(input int beam, input longint block, input int depth);
    return int'((block - longint'(epoch_block[beam])) % depth);
  endfunction

  task automatic window_request(input int beam, input int subband, input int trial,
                                input longint first, input int beats, input longint token);
    bit     seen_flagged;
    bit     seen_guard;
    bit     seen_bad;
    longint previous_block;
    bit     previous_dram;
    seen_flagged   = 1'b0;
    seen_guard     = 1'b0;
    seen_bad       = 1'b0;
    previous_block = -1;
    previous_dram  = 1'b0;
    window_requests++;
    for (int beat = 0; beat < beats; beat++) begin
      beat_expect_t item;
      longint       sample_seq;
      longint       block;
      int           half;
      bit           guard;
      bit           flagged;
      bit           bad;
      sample_seq = first + beat * 16;
      block      = sample_seq >> 5;
      half       = int'((sample_seq >> 4) & 1);
      guard      = block > token || token - block > effective_delay;
      flagged    = !guard && block < reader2_first[beam];
      bad        = !guard && !flagged && bad_series.exists(key(beam, block));
      seen_guard |= guard;
      seen_flagged |= flagged;
      seen_bad |= bad;
      item.lenient = lenient_reads && !guard && !flagged && !bad;
      item.invalid = guard || bad;
      item.last    = beat == beats - 1;
      item.tag     = 8'(window_requests);
      if (guard || bad) item.data = {16{16'h003F}};
      else if (flagged) item.data = '0;
      else item.data = series_beat(beam, subband, trial, block, half);
      window_expect.push_back(item);

      // Bursts that must split at the ring wrap or a 4 KB page
      if (block != previous_block) begin
        bit dram;
        dram = !guard && !flagged && !bad;
        if (dram && previous_dram) begin
          longint series_index;
          longint previous_address;
          series_index = (longint'(beam) * NUM_SUBBANDS + subband) * 128 + trial;
          previous_address = longint'(SUBBAND_BASE) +
              (series_index * ring_blocks + slot_of(beam, previous_block, ring_blocks)) * 64;
          if (slot_of(beam, block, ring_blocks) == 0 || ((previous_address + 64) % 4096) == 0) begin
            window_crossings++;
          end
        end
        previous_block = block;
        previous_dram  = dram;
      end
    end
    if (seen_guard) window_guard++;
    if (seen_flagged) window_flagged++;
    if (seen_bad) window_bad++;

    window_read.req_valid     <= 1'b1;
    window_read.req_beam      <= beam_t'(beam);
    window_read.req_subband   <= subband_t'(subband);
    window_read.req_trial     <= coarse_trial_t'(trial);
    window_read.req_first_seq <= seq_t'(first);
    window_read.req_beats     <= 3'(beats);
    window_read.req_tag       <= 8'(window_requests);
    do @(posedge clk); while (!window_read.req_ready);
  endtask

  bit window_beat_bad;

  always @(posedge clk) begin
    if (!reset && window_read.rsp_valid) begin
      beat_expect_t item;
      if (window_expect.size() == 0) begin
        $display("TEST FAILED: window response without request");
        errors++;
      end else begin
        item = window_expect.pop_front();
        if (item.lenient && window_read.rsp_invalid) begin
          if (window_read.rsp_data != {16{16'h003F}}) begin
            $display("TEST FAILED: cut window beat carries data");
            errors++;
          end
          window_beat_bad = 1'b1;
        end else if (window_read.rsp_invalid != item.invalid || window_read.rsp_data != item.data) begin
          $display("TEST FAILED: window beat invalid %0b data %h, expected %0b %h",
                   window_read.rsp_invalid, window_read.rsp_data[63:0], item.invalid,
                   item.data[63:0]);
          errors++;
        end
        if (window_read.rsp_last != item.last || window_read.rsp_tag != item.tag) begin
          $display("TEST FAILED: window rsp_last %0b tag %0d, expected %0b %0d",
                   window_read.rsp_last, window_read.rsp_tag, item.last, item.tag);
          errors++;
        end
        if (item.last) begin
          if (window_beat_bad) window_cut++;
          else if (item.lenient) window_dram_valid++;
          window_beat_bad = 1'b0;
        end
      end
    end
  end

  task automatic run_stage2();
    int bases[$];
    forever begin
      block_token_t token;
      sb2_token.ready <= 1'b1;
      do @(posedge clk); while (!sb2_token.valid);
      token = sb2_token.token;
      sb2_token.ready <= 1'b0;
      if (completed2[token.beam].size() == 0 ||
          longint'(token.block) != completed2[token.beam][0].block ||
          token.epoch_start != completed2[token.beam][0].epoch) begin
        $display("TEST FAILED: stage-2 token beam %0d block %0d epoch %0b", token.beam,
                 token.block, token.epoch_start);
        errors++;
      end else begin
        if (token.epoch_start) reader2_first[token.beam] = longint'(token.block);
        void'(completed2[token.beam].pop_front());
      end

      // Windows as stage 2 places them, up to the maximum delay
      bases = '{0, 9, 30, 47, 70, 32 * effective_delay - 15};
      for (int subband = 0; subband < NUM_SUBBANDS; subband++) begin
        for (int trial_index = 0; trial_index < TRIALS_USED; trial_index++) begin
          int trial;
          trial = TRIAL_LIST[trial_index];
          foreach (bases[index]) begin
            longint x;
            longint a;
            if (bases[index] > 32 * effective_delay - 15) continue;
            x = longint'(token.block) * 32 - bases[index] - 15;
            a = x % 16;
            window_request(token.beam, subband, trial, x - a, (a <= 1) ? 3 : 4, token.block);
          end
        end
      end
      if (probes) begin
        window_request(token.beam, 0, 0, (longint'(token.block) - effective_delay - 1) * 32 + 16, 1,
                       token.block);
        window_request(token.beam, 1, TRIAL_LIST[1], longint'(token.block) * 32 + 16, 2,
                       token.block);
      end
      window_read.req_valid <= 1'b0;
      while (window_expect.size() != 0) @(posedge clk);

      sb2_done.valid <= 1'b1;
      sb2_done.token <= token;
      do @(posedge clk); while (!sb2_done.ready);
      sb2_done.valid <= 1'b0;
      stage2_blocks++;
    end
  endtask

  // ---------------------------------------------------------------------------
  // Layout check against the specification
  // ---------------------------------------------------------------------------
  task automatic check_layout();
    for (int beam = 0; beam < NUM_BEAMS; beam++) begin
      longint block;
      longint address;
      seq_t   seq;
      block = start_block + blocks - 1;
      seq   = seq_t'(block * 32 + 7);
      if (bad_input.exists(key(beam, block))) continue;
      address = longint'(INPUT_BASE) +
          ((longint'(beam) * 8 + slot_of(beam, block, 8)) * 32 + 7) * NUM_CHANNELS + 32;
      if (u_dram.peek(40'(address)) != spectrum_beat(beam, seq, 1)) begin
        $display("TEST FAILED: input ring layout, beam %0d", beam);
        errors++;
      end
      if (fatal_error || bad_series.exists(key(beam, block))) continue;
      address = longint'(SUBBAND_BASE) +
                ((((longint'(beam) * NUM_SUBBANDS + 3) * 128 + TRIAL_LIST[1]) * ring_blocks +
                  slot_of(beam, block, ring_blocks)) * 64) + 32;
      if (u_dram.peek(40'(address)) != series_beat(beam, 3, TRIAL_LIST[1], block, 1)) begin
        $display("TEST FAILED: subband ring layout, beam %0d", beam);
        errors++;
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  task automatic start_reset(input int ring, input int delay, input int timeout);
    reset <= 1'b1;
    repeat (2) @(posedge clk);
    ring_blocks     = ring;
    max_delay       = delay;
    effective_delay = (delay > ring - 2) ? ring - 2 : delay;
    cfg_memory.input_ring_base     <= INPUT_BASE;
    cfg_memory.subband_ring_base   <= SUBBAND_BASE + 40'h0ABC;
    cfg_memory.subband_ring_blocks <= 8'(ring);
    cfg_memory.max_delay_blocks    <= 8'(delay);
    cfg_memory.response_timeout    <= 16'(timeout);
    spectrum.valid                 <= 1'b0;
    sb1_token.ready                <= 1'b0;
    sb2_token.ready                <= 1'b0;
    sb1_done.valid                 <= 1'b0;
    sb2_done.valid                 <= 1'b0;
    tile_read.req_valid            <= 1'b0;
    window_read.req_valid          <= 1'b0;
    series_write.valid             <= 1'b0;
    tile_expect.delete();
    window_expect.delete();
    bad_input.delete();
    bad_series.delete();
    for (int beam = 0; beam < NUM_BEAMS; beam++) begin
      epoch_seq[beam]   = seq_t'(start_block * 32 + ((beam == LATE_BEAM) ? LATE_OFFSET : 0));
      epoch_block[beam] = start_block;
      completed1[beam].delete();
      completed2[beam].delete();
      jump_at[beam]    = -1;
      jump_seq[beam]   = '0;
      jump_epoch[beam] = 1'b0;
      reader1_first[beam] = epoch_seq[beam];
      reader2_first[beam] = start_block;
    end
    foreach (counts[index]) counts[index] = 0;
    foreach (log_codes[index]) log_codes[index] = 0;
    foreach (log_responses[index]) log_responses[index] = '0;
    spectra_sent      = 0;
    blocks_expected   = 0;
    spectra_done      = 1'b0;
    series_sent       = 0;
    stage1_blocks     = 0;
    stage2_blocks     = 0;
    tile_requests     = 0;
    tile_flagged      = 0;
    tile_guard        = 0;
    tile_bad          = 0;
    tile_cut          = 0;
    tile_dram_valid   = 0;
    window_requests   = 0;
    window_flagged    = 0;
    window_guard      = 0;
    window_bad        = 0;
    window_cut        = 0;
    window_dram_valid = 0;
    window_crossings  = 0;
    repeat (8) @(posedge clk);
    reset <= 1'b0;
    @(posedge clk);
  endtask

  task automatic run_traffic();
    fork
      begin : traffic
        fork
          run_spectra();
          run_stage1();
          run_stage2();
        join_none
        while (!(spectra_done && stage2_blocks == blocks_expected) &&
               (traffic_limit == 0 || cycle < traffic_limit)) begin
          @(posedge clk);
          if (cycle > WATCHDOG) begin
            $display("TEST FAILED: watchdog, %0d of %0d blocks through stage 2", stage2_blocks,
                     blocks_expected);
            $display("spectra %0d, stage-1 blocks %0d, tile requests %0d, window requests %0d",
                     spectra_sent, stage1_blocks, tile_requests, window_requests);
            $display(
                "input state %0d series state %0d w_active %0b awvalid %0b wvalid %0b stage1 expect %0d window expect %0d",
                u_dut.u_input_writer.state, u_dut.u_series_writer.state, u_dut.u_axi.w_active,
                awvalid, wvalid, tile_expect.size(), window_expect.size());
            $display("fatal %0b, timeouts %0d %0d %0d %0d, late %0d %0d %0d %0d", fatal_error,
                     counts[14], counts[15], counts[16], counts[17], counts[18], counts[19],
                     counts[20], counts[21]);
            $fatal(1);
          end
        end
        disable fork;
      end
    join
  endtask

  task automatic expect_count(input logic [7:0] id, input int value, input string name);
    if (counts[id] != value) begin
      $display("TEST FAILED: counter %s is %0d, expected %0d", name, counts[id], value);
      errors++;
    end
  endtask

  task automatic expect_no_faults(input bit allow_read_faults);
    for (int id = 2; id <= 25; id++) begin
      if (id >= 8 && id <= 13) continue;
      if (allow_read_faults && (id == 6 || id == 7 || (id >= 14 && id <= 24))) continue;
      if (counts[id] != 0) begin
        $display("TEST FAILED: fault counter %0d is %0d", id, counts[id]);
        errors++;
      end
    end
  endtask

  task automatic check_read_counts();
    expect_count(MEM_SPECTRA, spectra_sent, "SPECTRA");
    expect_count(MEM_TILE_FLAGGED, tile_flagged, "TILE_FLAGGED");
    expect_count(MEM_TILE_GUARD, tile_guard, "TILE_GUARD");
    expect_count(MEM_TILE_BAD_SLOT, tile_bad, "TILE_BAD_SLOT");
    expect_count(MEM_WINDOW_FLAGGED, window_flagged, "WINDOW_FLAGGED");
    expect_count(MEM_WINDOW_GUARD, window_guard, "WINDOW_GUARD");
    expect_count(MEM_WINDOW_BAD_SLOT, window_bad, "WINDOW_BAD_SLOT");
  endtask

  // Done tokens naming no granted block, and a series write outside any grant
  task automatic send_stray_traffic();
    block_token_t token;
    longint       bursts;
    bursts            = u_dram.write_bursts;
    token.beam        = beam_t'(0);
    token.block       = block_t'(start_block + 100);
    token.bank        = 1'b0;
    token.epoch_start = 1'b0;
    sb1_done.valid <= 1'b1;
    sb1_done.token <= token;
    do @(posedge clk); while (!sb1_done.ready);
    sb1_done.valid <= 1'b0;
    token.beam = beam_t'(1);
    sb2_done.valid <= 1'b1;
    sb2_done.token <= token;
    do @(posedge clk); while (!sb2_done.ready);
    sb2_done.valid <= 1'b0;
    for (int half = 0; half < 2; half++) begin
      series_write.valid   <= 1'b1;
      series_write.beam    <= beam_t'(2);
      series_write.block   <= block_t'(start_block + 50);
      series_write.subband <= '0;
      series_write.trial   <= '0;
      series_write.last    <= half == 1;
      series_write.data    <= '0;
      do @(posedge clk); while (!series_write.ready);
    end
    series_write.valid <= 1'b0;
    repeat (200) @(posedge clk);
    expect_count(MEM_TOKEN_ERROR, 2, "TOKEN_ERROR");
    expect_count(MEM_SERIES_REJECTED, 1, "SERIES_REJECTED");
    if (last_log_info[MEM_TOKEN_ERROR] != {1'b1, 4'd0, block_t'(start_block + 100)} ||
        last_log_info[MEM_SERIES_REJECTED][26:0] != 27'(start_block + 50) ||
        u_dram.write_bursts != bursts) begin
      $display("TEST FAILED: stray done tokens or series write");
      errors++;
    end
  endtask

  // DR-3 on one read ID, a late response with reads queued behind it, then a
  // dropped one whose quarantine ends in the second, fatal timeout
  task automatic run_timeout_case(input int id);
    int timeout_code;
    int late_code;
    timeout_code = 14 + id;
    late_code    = 18 + id;
    lenient_reads = 1'b1;
    u_dram.inject_read_error(id, FAULT_LATE, 60, 600);
    fork
      run_traffic();
      begin
        int valid_before;
        while (log_codes[late_code] == 0 && !(spectra_done && stage2_blocks == blocks_expected))
        @(posedge clk);
        if (log_codes[late_code] == 0) begin
          $display("TEST FAILED: ID %0d never returned to service", id);
          errors++;
        end
        if (last_log_info[timeout_code][15:0] < 2) begin
          $display("TEST FAILED: timeout with %0d bursts outstanding, expected reads queued",
                   last_log_info[timeout_code][15:0]);
          errors++;
        end
        valid_before = (id == 2) ? tile_dram_valid : window_dram_valid;
        repeat (3000) @(posedge clk);
        if (((id == 2) ? tile_dram_valid : window_dram_valid) <= valid_before) begin
          $display("TEST FAILED: ID %0d did not return to service", id);
          errors++;
        end
        if (fatal_error) begin
          $display("TEST FAILED: fatal after a late response");
          errors++;
        end
        u_dram.inject_read_error(id, FAULT_DROP, 20);
      end
    join
    if (!fatal_error) begin
      $display("TEST FAILED: no fatal error after a dropped response");
      errors++;
    end
    expect_count(8'(timeout_code), 2, "TIMEOUT");
    expect_count(MEM_FATAL, 1, "FATAL");
    if (counts[late_code] < 1 || log_codes[late_code] != 1 || log_codes[MEM_FATAL] != 1) begin
      $display("TEST FAILED: late %0d, recovered logs %0d, fatal logs %0d", counts[late_code],
               log_codes[late_code], log_codes[MEM_FATAL]);
      errors++;
    end
    if (((id == 2) ? tile_cut : window_cut) < 2) begin
      $display("TEST FAILED: too few cut requests on ID %0d", id);
      errors++;
    end
  endtask

  // ---------------------------------------------------------------------------
  // Spectrum decided before an ID-0 timeout
  // ---------------------------------------------------------------------------
  // The next ID-0 address is held on AW with every ID-0 B response until ID 0
  // times out, so the spectrum behind it has passed its decision and waits for
  // the write address channel. Nothing new may be presented on ID 0 until the
  // failed bursts have all been answered.
  bit quarantine_open;
  int quarantine_owed;
  int quarantine_answered;
  int quarantine_total_owed;
  int decided_waiting;
  bit aw_waiting;

  always @(posedge clk) begin
    if (reset) begin
      quarantine_open = 1'b0;
      aw_waiting <= 1'b0;
    end else begin
      aw_waiting <= awvalid && !awready;
      if (quarantine_open && awvalid && !aw_waiting && awid == AXI_ID_INPUT) begin
        $display("TEST FAILED: ID-0 address 0x%h presented in quarantine at cycle %0d", awaddr,
                 cycle);
        errors++;
      end
      if (quarantine_open && bvalid && bready && bid == AXI_ID_INPUT) begin
        quarantine_answered++;
        if (quarantine_answered == quarantine_owed) quarantine_open = 1'b0;
      end
    end
  end

  task automatic run_decided_timeouts(input int repetitions);
    for (int repetition = 0; repetition < repetitions; repetition++) begin
      int timeouts_before;
      int timeout_logs_before;
      int timeout;
      timeout = 150 + (repetition * 7) % 27;
      cfg_memory.response_timeout <= 16'(timeout);
      repeat (60 + (repetition * 13) % 50) @(posedge clk);
      timeouts_before     = counts[MEM_TIMEOUT_ID0];
      timeout_logs_before = log_codes[MEM_TIMEOUT_ID0];
      u_dram.hold_writes(int'(AXI_ID_INPUT), int'(AXI_ID_INPUT));
      while (counts[MEM_TIMEOUT_ID0] == timeouts_before ||
             log_codes[MEM_TIMEOUT_ID0] == timeout_logs_before) begin
        @(posedge clk);
        if (spectra_done) begin
          $display("TEST FAILED: spectra ran out in repetition %0d", repetition);
          $fatal(1);
        end
      end
      // State 3 of the input writer is STATE_REQUEST
      if (u_dut.u_input_writer.state == 3'd3) decided_waiting++;
      quarantine_owed     = int'(last_log_info[MEM_TIMEOUT_ID0][15:0]);
      quarantine_answered = 0;
      quarantine_open     = 1'b1;
      quarantine_total_owed += quarantine_owed;
      u_dram.hold_writes(-1, int'(AXI_ID_INPUT));
      repeat (20) @(posedge clk);
      u_dram.hold_writes(-1, -1);
      while (log_codes[MEM_LATE_ID0] != repetition + 1 && !fatal_error) @(posedge clk);
      if (fatal_error) begin
        $display("TEST FAILED: fatal error in repetition %0d", repetition);
        errors++;
        return;
      end
    end
  endtask

  initial begin
    errors                 = 0;
    cycle                  = 0;
    lenient_reads          = 1'b0;
    probes                 = 1'b0;
    invalid_spectrum_index = -1;
    input_fault_index      = -1;
    series_fault_index     = -1;
    blocks                 = 8;
    start_block            = 1000;
    traffic_limit          = 0;
    if (!$value$plusargs("scenario=%s", scenario)) scenario = "basic";
    $display("scenario %s", scenario);

    case (scenario)
      "basic": begin
        start_reset(5, 3, 2000);
        run_traffic();
        check_read_counts();
        expect_no_faults(1'b0);
        check_layout();
        if (window_crossings == 0) begin
          $display("TEST FAILED: no window burst met a ring wrap or 4 KB page");
          errors++;
        end
        $display("window requests %0d, split at wrap or page %0d", window_requests,
                 window_crossings);
      end

      "reset": begin
        // Reset in mid-traffic, then a new epoch at another block
        start_reset(5, 3, 2000);
        traffic_limit = cycle + 15000;
        run_traffic();
        if (stage1_blocks == 0 || spectra_done) begin
          $display("TEST FAILED: reset did not fall in mid-traffic");
          errors++;
        end
        traffic_limit = 0;
        start_block   = 3000;
        start_reset(5, 3, 2000);
        run_traffic();
        check_read_counts();
        expect_no_faults(1'b0);
        check_layout();
      end

      "epoch": begin
        // Beam 2 restarts with epoch_start in mid-block, beam 3 jumps without it
        start_reset(6, 4, 2000);
        jump_at[2]    = longint'(start_block + 3) * 32 + 10;
        jump_seq[2]   = seq_t'((start_block + 5) * 32);
        jump_epoch[2] = 1'b1;
        jump_at[3]    = longint'(start_block + 4) * 32 + 20;
        jump_seq[3]   = seq_t'((start_block + 6) * 32 + 4);
        jump_epoch[3] = 1'b0;
        run_traffic();
        check_read_counts();
        expect_count(MEM_SEQUENCE_ERROR, 1, "SEQUENCE_ERROR");
        if (last_log_info[MEM_SEQUENCE_ERROR] != 32'((start_block + 6) * 32 + 4)) begin
          $display("TEST FAILED: sequence error log info %0d", last_log_info[MEM_SEQUENCE_ERROR]);
          errors++;
        end
        if (blocks_expected != NUM_BEAMS * blocks - 2) begin
          $display("TEST FAILED: %0d blocks completed", blocks_expected);
          errors++;
        end
      end

      "dr3_write": begin
        // Late write response on ID 0, then a dropped one on ID 1
        start_reset(5, 3, 400);
        lenient_reads = 1'b1;
        u_dram.inject_write_error(0, FAULT_LATE, 200, 600);
        fork
          run_traffic();
          begin
            while (log_codes[18] == 0 && !(spectra_done && stage2_blocks == blocks_expected))
            @(posedge clk);
            if (log_codes[18] == 0) begin
              $display("TEST FAILED: ID 0 never returned to service");
              errors++;
            end
            if (fatal_error) begin
              $display("TEST FAILED: fatal after a late write response");
              errors++;
            end
            repeat (3000) @(posedge clk);
            u_dram.inject_write_error(1, FAULT_DROP, 30);
          end
        join
        if (!fatal_error || counts[14] != 1 || counts[15] != 1 || counts[MEM_FATAL] != 1 ||
            counts[18] < 1 || log_codes[18] != 1 || counts[MEM_INPUT_WRITE_ERROR] < 1) begin
          $display("TEST FAILED: write timeouts, fatal %0b timeouts %0d %0d late %0d", fatal_error,
                   counts[14], counts[15], counts[18]);
          errors++;
        end
        // No burst failed with an error response, so every write error names code 0
        if (log_responses[MEM_INPUT_WRITE_ERROR] != 4'b0001 ||
            (log_responses[MEM_SERIES_WRITE_ERROR] & 4'b1110) != 4'b0000) begin
          $display("TEST FAILED: write errors logged with response codes %b (input), %b (series)",
                   log_responses[MEM_INPUT_WRITE_ERROR], log_responses[MEM_SERIES_WRITE_ERROR]);
          errors++;
        end
      end

      "timeout_decided": begin
        blocks        = 24;
        lenient_reads = 1'b1;
        start_reset(5, 3, 150);
        quarantine_total_owed = 0;
        decided_waiting       = 0;
        fork
          run_traffic();
          run_decided_timeouts(40);
        join
        if (fatal_error || counts[MEM_TIMEOUT_ID0] != 40 || log_codes[MEM_LATE_ID0] != 40 ||
            counts[MEM_LATE_ID0] != quarantine_total_owed ||
            counts[MEM_INPUT_WRITE_ERROR] != quarantine_total_owed) begin
          $display("TEST FAILED: fatal %0b timeouts %0d returns %0d late %0d errors %0d owed %0d",
                   fatal_error, counts[MEM_TIMEOUT_ID0], log_codes[MEM_LATE_ID0],
                   counts[MEM_LATE_ID0], counts[MEM_INPUT_WRITE_ERROR], quarantine_total_owed);
          errors++;
        end
        if (decided_waiting < 30) begin
          $display("TEST FAILED: a decided spectrum waited at only %0d of 40 timeouts",
                   decided_waiting);
          errors++;
        end
        $display("%0d timeouts met a decided spectrum, %0d bursts failed", decided_waiting,
                 quarantine_total_owed);
      end

      "dr3_tile": begin
        start_reset(5, 3, 400);
        run_timeout_case(2);
      end

      "dr3_window": begin
        start_reset(5, 3, 400);
        run_timeout_case(3);
      end

      "dr11": begin
        probes = 1'b1;
        start_reset(6, 4, 2000);
        run_traffic();
        check_read_counts();
        expect_no_faults(1'b0);

        // Maximum delay beyond K - 2, after a reset in mid-traffic
        blocks = 4;
        start_reset(6, 5, 2000);
        run_traffic();
        check_read_counts();
        if (counts[MEM_CONFIG_ERROR] != 1 || log_codes[MEM_CONFIG_ERROR] != 1 ||
            last_log_info[MEM_CONFIG_ERROR][15:0] != 16'h0605) begin
          $display("TEST FAILED: configuration error not reported");
          errors++;
        end
      end

      "errors": begin
        lenient_reads          = 1'b1;
        invalid_spectrum_index = 300;
        input_fault_index      = 900;
        series_fault_index     = 70;
        start_reset(5, 3, 2000);
        u_dram.inject_read_error(2, FAULT_SLVERR, 100);
        u_dram.inject_read_error(3, FAULT_DECERR, 150);
        u_dram.inject_write_error(0, FAULT_SLVERR, input_fault_index);
        u_dram.inject_write_error(1, FAULT_DECERR, series_fault_index);
        run_traffic();
        send_stray_traffic();
        check_read_counts();
        expect_count(MEM_INVALID_SPECTRA, 1, "INVALID_SPECTRA");
        expect_count(MEM_INPUT_WRITE_ERROR, 1, "INPUT_WRITE_ERROR");
        expect_count(MEM_SERIES_WRITE_ERROR, 1, "SERIES_WRITE_ERROR");
        expect_count(MEM_TILE_READ_ERROR, 1, "TILE_READ_ERROR");
        expect_count(MEM_WINDOW_READ_ERROR, 1, "WINDOW_READ_ERROR");
        if (tile_cut != 1 || window_cut != 1) begin
          $display("TEST FAILED: cut requests tile %0d window %0d, expected 1 and 1", tile_cut,
                   window_cut);
          errors++;
        end
        if (last_log_info[MEM_TILE_READ_ERROR][31:30] != 2'd2 ||
            last_log_info[MEM_WINDOW_READ_ERROR][31:30] != 2'd3 ||
            last_log_info[MEM_INPUT_WRITE_ERROR][31:30] != 2'd2 ||
            last_log_info[MEM_SERIES_WRITE_ERROR][31:30] != 2'd3) begin
          $display("TEST FAILED: response codes in the log");
          errors++;
        end
      end

      default: begin
        $display("TEST FAILED: unknown scenario %s", scenario);
        $fatal(1);
      end
    endcase

    $display("tile requests %0d (flagged %0d guard %0d bad %0d cut %0d), window requests %0d",
             tile_requests, tile_flagged, tile_guard, tile_bad, tile_cut, window_requests);
    $display("cycles %0d, read bursts %0d, write bursts %0d", cycle, u_dram.read_bursts,
             u_dram.write_bursts);
    for (int id = 0; id <= 26; id++) begin
      if (counts[id] != 0 || log_codes[id] != 0) begin
        $display("counter %0d: %0d increments, %0d log events", id, counts[id], log_codes[id]);
      end
    end
    if (errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED: %0d errors", errors);
      $fatal(1);
    end
  end

endmodule
