// =============================================================================
// pmt_tb_coverage.svh : cover points of the end-to-end tests
// =============================================================================

// Included in tb_pmt_top. Verilator returns 0 from get_coverage(), so the bins
// are read from the coverage file by make coverage.

// -----------------------------------------------------------------------------
// Candidate records: box width against trial range
// -----------------------------------------------------------------------------
localparam int TRIAL_QUARTER = NUM_FINE_TRIALS / 4;

covergroup cg_record with function sample (int unsigned width, int unsigned trial);
  cp_width: coverpoint width {
    bins width_1 = {0};
    bins width_2 = {1};
    bins width_4 = {2};
    bins width_8 = {3};
    bins width_16 = {4};
    bins width_32 = {5};
    bins width_64 = {6};
  }
  cp_trial: coverpoint trial {
    bins first_quarter = {[0 : TRIAL_QUARTER - 1]};
    bins second_quarter = {[TRIAL_QUARTER : 2 * TRIAL_QUARTER - 1]};
    bins third_quarter = {[2 * TRIAL_QUARTER : 3 * TRIAL_QUARTER - 1]};
    bins fourth_quarter = {[3 * TRIAL_QUARTER : NUM_FINE_TRIALS - 1]};
  }
  x_width_trial: cross cp_width, cp_trial;
endgroup

// -----------------------------------------------------------------------------
// Drop reasons of pmt_ing and pmt_rob (counter ids)
// -----------------------------------------------------------------------------
covergroup cg_ing_drop with function sample (int unsigned counter);
  cp_reason: coverpoint counter {
    bins truncated = {1};
    bins fcs = {2};
    bins length = {3};
    bins destination_mac = {4};
    bins ethertype = {5};
    bins vid_reserved = {6};
    bins ip_header = {7};
    bins ip_checksum = {8};
    bins ip_destination = {9};
    bins udp = {10};
    bins beamformer_header = {11};
    bins admission = {12};
  }
endgroup

covergroup cg_rob_drop with function sample (int unsigned counter);
  cp_reason: coverpoint counter {
    bins duplicate = {1};
    bins late = {2};
    bins ahead = {3};
    bins outside = {4};
    bins overrun = {5};
    bins rejoin_drop = {6};
    bins aborted = {7};
  }
endgroup

// -----------------------------------------------------------------------------
// Fault kinds: unit and code of every entry the error log takes
// -----------------------------------------------------------------------------
covergroup cg_fault with function sample (logic [11:0] kind);
  cp_kind: coverpoint kind {
    bins ing_truncated = {12'h101};
    bins ing_fcs = {12'h102};
    bins ing_length = {12'h103};
    bins ing_ethertype = {12'h105};
    bins ing_vid_reserved = {12'h106};
    bins ing_ip_header = {12'h107};
    bins ing_ip_checksum = {12'h108};
    bins ing_ip_destination = {12'h109};
    bins ing_udp = {12'h10A};
    bins ing_beamformer_header = {12'h10B};
    bins ing_admission = {12'h10C};
    bins ing_source_move = {12'h10D};
    bins rob_beam_lost = {12'h201};
    bins rob_beam_ahead = {12'h202};
    bins rob_stream_resync = {12'h203};
    bins rob_free_error = {12'h204};
    bins rob_beam_rejoin = {12'h205};
    bins rob_queue_error = {12'h206};
    bins rob_buffer_recovered = {12'h207};
    bins nrm_statistics_ecc = {12'h301};
    bins nrm_read_error = {12'h302};
    bins nrm_buffer_ecc = {12'h303};
    bins mem_sequence_error = {12'h402};
    bins mem_input_write_error = {12'h403};
    bins mem_series_write_error = {12'h404};
    bins mem_series_rejected = {12'h405};
    bins mem_tile_read_error = {12'h406};
    bins mem_window_read_error = {12'h407};
    bins mem_tile_guard = {12'h40C};
    bins mem_window_guard = {12'h40D};
    bins mem_timeout_id0 = {12'h40E};
    bins mem_timeout_id1 = {12'h40F};
    bins mem_timeout_id2 = {12'h410};
    bins mem_timeout_id3 = {12'h411};
    bins mem_recovered_id0 = {12'h412};
    bins mem_recovered_id1 = {12'h413};
    bins mem_recovered_id2 = {12'h414};
    bins mem_recovered_id3 = {12'h415};
    bins mem_unexpected_response = {12'h416};
    bins mem_token_error = {12'h417};
    bins mem_fatal = {12'h418};
    bins mem_config_error = {12'h419};
    bins sb1_overrun = {12'h501};
    bins sb1_table_write_reject = {12'h502};
    bins sb1_load_error = {12'h503};
    bins sb1_double_bit_error = {12'h504};
    bins sb1_no_valid_table = {12'h505};
    bins sb1_invalid_unit = {12'h506};
    bins sb1_table_repaired = {12'h507};
    bins sb2_table_write_reject = {12'h602};
    bins sb2_load_error = {12'h603};
    bins sb2_double_bit_error = {12'h604};
    bins sb2_no_valid_table = {12'h605};
    bins sb2_invalid_unit = {12'h606};
    bins sb2_table_repaired = {12'h607};
    bins box_history_ecc = {12'h701};
    bins box_statistics_ecc = {12'h702};
    bins cnd_table_full = {12'h801};
    bins cnd_table_ecc = {12'h802};
    bins coi_map_read = {12'h901};
    bins coi_map_mark = {12'h902};
    bins coi_record_lost = {12'h903};
    bins coi_chain_read = {12'h904};
    bins dma_write_error = {12'hA01};
    bins dma_count_lost = {12'hA02};
    bins csr_write_rejected = {12'hB01};
    bins csr_commit_rejected = {12'hB02};
    bins csr_table_load_error = {12'hB03};
    bins csr_ecc_uncorrectable = {12'hB04};
    bins csr_counter_restarted = {12'hB05};
  }
endgroup

// -----------------------------------------------------------------------------
// Corner cases and configuration changes in mid-run
// -----------------------------------------------------------------------------
typedef enum int {
  CORNER_SEQUENCE_WRAP,
  CORNER_BURST_BOUNDARY,
  CORNER_ALL_MASKED,
  CORNER_MAX_DELAY_RING_WRAP,
  CORNER_WINDOW_ECC_RING_FULL,
  CORNER_THRESHOLD_COMMIT,
  CORNER_BAND_COMMIT
} corner_t;

covergroup cg_corner with function sample (corner_t corner);
  cp_corner: coverpoint corner {
    bins sequence_wrap = {CORNER_SEQUENCE_WRAP};
    bins burst_boundary = {CORNER_BURST_BOUNDARY};
    bins all_masked = {CORNER_ALL_MASKED};
    bins max_delay_ring_wrap = {CORNER_MAX_DELAY_RING_WRAP};
    bins window_ecc_ring_full = {CORNER_WINDOW_ECC_RING_FULL};
    bins threshold_commit = {CORNER_THRESHOLD_COMMIT};
    bins band_commit = {CORNER_BAND_COMMIT};
  }
endgroup

cg_record   record_coverage = new();
cg_ing_drop ing_drop_coverage = new();
cg_rob_drop rob_drop_coverage = new();
cg_fault    fault_coverage = new();
cg_corner   corner_coverage = new();

// -----------------------------------------------------------------------------
// Sampling
// -----------------------------------------------------------------------------
// A ring-full drop counts as a storm for RING_FULL_SPAN cycles, which covers
// the window-cache error placed during the storm and its log entry.
localparam longint unsigned RING_FULL_SPAN = 200000;
localparam int unsigned DMA_DROP_RING_FULL = 1;
localparam int unsigned SB2_DOUBLE_BIT_ERROR = 4;
localparam int unsigned SB2_MEMORY_WINDOW = 1;
localparam logic [31:0] SEQUENCE_HIGH = 32'hFFFF_0000;
localparam logic [31:0] SEQUENCE_LOW = 32'h0000_FFFF;

seq_t            coverage_last_seq        [NUM_BEAMS];
bit              coverage_last_flagged    [NUM_BEAMS];
bit              coverage_seen            [NUM_BEAMS];
bit              coverage_mid_run;
bit              coverage_tables_written;
longint unsigned coverage_ring_full_cycle;
bit              coverage_ring_full_seen;

function automatic bit slot_flagged(slot_token_t token);
  return !token.has_buffer || token.present != '1;
endfunction

// A pulse at the top trial group sweeps MAX_DELAY_BLOCKS blocks before its
// peak at the low edge; the sweep crosses the wrap when its first block sits
// in a later ring slot than its last
function automatic bit crosses_ring_wrap(record_t record, int unsigned ring_blocks);
  longint unsigned last_block = longint'(record.peak_seq) / BLOCK_SPECTRA;
  longint unsigned sweep = 2 * longint'(record.peak_trial);
  longint unsigned first_block;
  if (ring_blocks == 0 || longint'(record.peak_seq) < sweep) return 1'b0;
  first_block = (longint'(record.peak_seq) - sweep) / BLOCK_SPECTRA;
  return first_block % ring_blocks > last_block % ring_blocks;
endfunction

always @(posedge clk) begin
  if (!reset_n) begin
    coverage_seen           <= '{default: 1'b0};
    coverage_mid_run        <= 1'b0;
    coverage_tables_written <= 1'b0;
    coverage_ring_full_seen <= 1'b0;
  end else begin
    // Records
    if (dut.output_records.valid && dut.output_records.ready) begin
      record_coverage.sample(int'(dut.output_records.record.width_index),
                             int'(dut.output_records.record.peak_trial));
      if (int'(dut.output_records.record.peak_trial) >= NUM_FINE_TRIALS - TRIALS_PER_GROUP &&
          crosses_ring_wrap(
              dut.output_records.record, int'(dut.cfg_memory.subband_ring_blocks)
          )) begin
        corner_coverage.sample(CORNER_MAX_DELAY_RING_WRAP);
      end
    end

    // Drops
    if (dut.count_ing.valid) ing_drop_coverage.sample(int'(dut.count_ing.counter));
    if (dut.count_rob.valid) rob_drop_coverage.sample(int'(dut.count_rob.counter));
    if (dut.count_dma.valid && int'(dut.count_dma.counter) == DMA_DROP_RING_FULL) begin
      coverage_ring_full_seen  <= 1'b1;
      coverage_ring_full_cycle <= cycles;
    end

    // Error log entries as the log takes them
`ifndef PMT_TB_NETLIST
    if (dut.u_csr.u_log.grant != '0) begin
      fault_coverage.sample({dut.u_csr.u_log.chosen.unit, dut.u_csr.u_log.chosen.code[7:0]});
      if (dut.u_csr.u_log.chosen.unit == UNIT_SB2 &&
          int'(dut.u_csr.u_log.chosen.code) == SB2_DOUBLE_BIT_ERROR &&
          int'(dut.u_csr.u_log.chosen.info[31:28]) == SB2_MEMORY_WINDOW && coverage_ring_full_seen &&
          cycles - coverage_ring_full_cycle < RING_FULL_SPAN) begin
        corner_coverage.sample(CORNER_WINDOW_ECC_RING_FULL);
      end
    end
`endif

    // Slots leaving pmt_rob
    if (dut.slot.valid && dut.slot.ready) begin
      automatic int unsigned beam = int'(dut.slot.token.beam);
      automatic seq_t seq = dut.slot.token.seq;
      automatic bit flagged = slot_flagged(dut.slot.token);
      if (coverage_seen[beam] && coverage_last_seq[beam] >= SEQUENCE_HIGH && seq <= SEQUENCE_LOW) begin
        corner_coverage.sample(CORNER_SEQUENCE_WRAP);
      end
      if (coverage_seen[beam] && flagged && coverage_last_flagged[beam] &&
          seq == coverage_last_seq[beam] + 1 && seq % BLOCK_SPECTRA == 0) begin
        corner_coverage.sample(CORNER_BURST_BOUNDARY);
      end
      if (dut.cfg_search[dut.slot.token.bank].normalize.channel_mask == '1) begin
        corner_coverage.sample(CORNER_ALL_MASKED);
      end
      coverage_seen[beam]         <= 1'b1;
      coverage_last_seq[beam]     <= seq;
      coverage_last_flagged[beam] <= flagged;
    end

    // Commits once stage 2 has taken a block since the reset
    if (dut.sb2_token.valid && dut.sb2_token.ready) coverage_mid_run <= 1'b1;
    if (dut.plan_table.write_valid || dut.delay_table.write_valid) coverage_tables_written <= 1'b1;
`ifndef PMT_TB_NETLIST
    if (dut.u_csr.commit_applied) begin
      if (coverage_mid_run &&
          dut.cfg_search[0].detect.candidate_threshold != dut.cfg_search[1].detect.candidate_threshold) begin
        corner_coverage.sample(CORNER_THRESHOLD_COMMIT);
      end
      if (coverage_mid_run && coverage_tables_written) corner_coverage.sample(CORNER_BAND_COMMIT);
      coverage_tables_written <= 1'b0;
    end
`endif
  end
end
