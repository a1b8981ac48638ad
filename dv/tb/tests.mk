# =============================================================================
# tests.mk : end-to-end tests of pmt_top
# =============================================================================

TB_TOP   := tb_pmt_top
TB_RTL   := rtl/pmt_reduced.f rtl/pmt_checkers.f
TB_FILES := +incdir+dv/tb dv/common/pmt_lpddr5_model.sv dv/tb/pmt_tb_if.sv dv/tb/pmt_tb_pkg.sv \
            dv/tb/pmt_tb_latency.sv dv/tb/tb_pmt_top.sv
TB_CASES := python3 dv/tb/pmt_tb_cases.py
TB_DIR    = $(BUILD)/test/$(1)

TOP_TESTS += top_pulses top_loss top_reset_mac top_reset_core

# Dispersed pulses across the trial range, widths 1 to 64
top_pulses_TOP   := $(TB_TOP)
top_pulses_FILES := $(TB_FILES)
top_pulses_RTL   := $(TB_RTL)
top_pulses_SIZE  := reduced
top_pulses_PRE   := $(TB_CASES) dv/tests/cases/top_pulses/case.json $(call TB_DIR,top_pulses)
top_pulses_ARGS  := +test=stream +case=$(call TB_DIR,top_pulses) +truncated_count=0 +seed=1 +lpddr5_seed=1 \
                    +lpddr5_stall=20

# Packet loss, bursts, reordering and duplicates with heavy host backpressure
top_loss_TOP   := $(TB_TOP)
top_loss_FILES := $(TB_FILES)
top_loss_RTL   := $(TB_RTL)
top_loss_SIZE  := reduced
top_loss_PRE   := $(TB_CASES) dv/tests/cases/top_loss/case.json $(call TB_DIR,top_loss)
top_loss_ARGS  := +test=stream +case=$(call TB_DIR,top_loss) +truncated_count=0 +seed=2 +heavy=1 +lpddr5_seed=2 \
                  +lpddr5_stall=30

# MAC reset in frame 601 (beam 1, spectrum 150), beat 12
TOP_RESET_MAC_FRAME := 601
top_reset_mac_TOP   := $(TB_TOP)
top_reset_mac_FILES := $(TB_FILES)
top_reset_mac_RTL   := $(TB_RTL)
top_reset_mac_SIZE  := reduced
top_reset_mac_PRE   := $(TB_CASES) dv/tests/cases/top_reset_mac/case.json $(call TB_DIR,top_reset_mac) \
                       --cut-frame $(TOP_RESET_MAC_FRAME)
top_reset_mac_ARGS  := +test=reset_mac +case=$(call TB_DIR,top_reset_mac) +cut_frame=$(TOP_RESET_MAC_FRAME) \
                       +cut_beat=12 +truncated_count=1 +truncated_info=1 +seed=3 +lpddr5_seed=3 +lpddr5_stall=20

# Core reset in frame 562 of case a (beam 2, spectrum 140), then case b on the fresh core
top_reset_core_TOP   := $(TB_TOP)
top_reset_core_FILES := $(TB_FILES)
top_reset_core_RTL   := $(TB_RTL)
top_reset_core_SIZE  := reduced
top_reset_core_PRE   := $(TB_CASES) dv/tests/cases/top_reset_core/case_a.json $(call TB_DIR,top_reset_core)/a \
                        && $(TB_CASES) dv/tests/cases/top_reset_core/case_b.json $(call TB_DIR,top_reset_core)/b
top_reset_core_ARGS  := +test=reset_core +case=$(call TB_DIR,top_reset_core)/a \
                        +case_b=$(call TB_DIR,top_reset_core)/b +cut_frame=562 +cut_beat=20 +truncated_info=0 +seed=4 \
                        +lpddr5_seed=4 +lpddr5_stall=20

TOP_TESTS += top_grid top_bursts top_faults top_jump top_ahead top_outage top_lost top_wrap top_zero_dm top_no_zero_dm top_no_coincidence

# Pulses on a grid of trials and widths. The run stops at 23 blocks, once the
# last record has left, because later blocks add no record or trigger message.
top_grid_TOP    := $(TB_TOP)
top_grid_FILES  := $(TB_FILES)
top_grid_RTL    := $(TB_RTL)
top_grid_SIZE   := reduced
top_grid_PARAMS := 
top_grid_PRE    := $(TB_CASES) dv/tests/cases/top_grid/case.json $(call TB_DIR,top_grid)
top_grid_ARGS   := +test=stream +case=$(call TB_DIR,top_grid) +truncated_count=0 +seed=11 \
                  +lpddr5_seed=11 +lpddr5_stall=20

# Random loss of 1 %, reordering and duplicates, with loss bursts of 20 spectra
# on beam 1 and 64 on beam 3. The run stops at 20 blocks, once the record of
# beam 2's pulse has left.
top_bursts_TOP    := $(TB_TOP)
top_bursts_FILES  := $(TB_FILES)
top_bursts_RTL    := $(TB_RTL)
top_bursts_SIZE   := reduced
top_bursts_PARAMS := 
top_bursts_PRE    := $(TB_CASES) dv/tests/cases/top_bursts/case.json $(call TB_DIR,top_bursts)
top_bursts_ARGS   := +test=stream +case=$(call TB_DIR,top_bursts) +truncated_count=0 +seed=12 \
                  +lpddr5_seed=12 +lpddr5_stall=20

# Frame faults, VLAN classes and admission drops
top_faults_TOP    := $(TB_TOP)
top_faults_FILES  := $(TB_FILES)
top_faults_RTL    := $(TB_RTL)
top_faults_SIZE   := reduced
top_faults_PARAMS := 
top_faults_PRE    := $(TB_CASES) dv/tests/cases/top_faults/case.json $(call TB_DIR,top_faults)
top_faults_ARGS   := +test=stream +case=$(call TB_DIR,top_faults) +truncated_count=0 +seed=13 \
                  +lpddr5_seed=13 +lpddr5_stall=20

# A jump of the whole stream starting a new epoch
top_jump_TOP    := $(TB_TOP)
top_jump_FILES  := $(TB_FILES)
top_jump_RTL    := $(TB_RTL)
top_jump_SIZE   := reduced
top_jump_PARAMS := 
top_jump_PRE    := $(TB_CASES) dv/tests/cases/top_jump/case.json $(call TB_DIR,top_jump)
top_jump_ARGS   := +test=stream +case=$(call TB_DIR,top_jump) +truncated_count=0 +seed=14 \
                  +lpddr5_seed=14 +lpddr5_stall=20

# One beam running ahead of the others (time base quorum). The run stops at
# 20 blocks, after the shifted beam has rejoined and the last record has left.
top_ahead_TOP    := $(TB_TOP)
top_ahead_FILES  := $(TB_FILES)
top_ahead_RTL    := $(TB_RTL)
top_ahead_SIZE   := reduced
top_ahead_PARAMS := 
top_ahead_PRE    := $(TB_CASES) dv/tests/cases/top_ahead/case.json $(call TB_DIR,top_ahead)
top_ahead_ARGS   := +test=stream +case=$(call TB_DIR,top_ahead) +truncated_count=0 +seed=15 \
                  +lpddr5_seed=15 +lpddr5_stall=20

# A link outage with one dead beam, then resync. The run stops at 21 blocks,
# once the last record has left.
top_outage_TOP    := $(TB_TOP)
top_outage_FILES  := $(TB_FILES)
top_outage_RTL    := $(TB_RTL)
top_outage_SIZE   := reduced
top_outage_PARAMS := 
top_outage_PRE    := $(TB_CASES) dv/tests/cases/top_outage/case.json $(call TB_DIR,top_outage)
top_outage_ARGS   := +test=stream +case=$(call TB_DIR,top_outage) +truncated_count=0 +seed=16 \
                  +lpddr5_seed=16 +lpddr5_stall=20

# A silent beam declared lost that returns. The run stops at 19 blocks, once
# the record of the pulse after its return has left.
top_lost_TOP    := $(TB_TOP)
top_lost_FILES  := $(TB_FILES)
top_lost_RTL    := $(TB_RTL)
top_lost_SIZE   := reduced
top_lost_PARAMS := 
top_lost_PRE    := $(TB_CASES) dv/tests/cases/top_lost/case.json $(call TB_DIR,top_lost)
top_lost_ARGS   := +test=stream +case=$(call TB_DIR,top_lost) +truncated_count=0 +seed=17 \
                  +lpddr5_seed=17 +lpddr5_stall=20

# Sequence wrap inside the run, at block 8. The run stops at 17 blocks, once
# the record of the pulse after the wrap has left.
top_wrap_TOP    := $(TB_TOP)
top_wrap_FILES  := $(TB_FILES)
top_wrap_RTL    := $(TB_RTL)
top_wrap_SIZE   := reduced
top_wrap_PARAMS := 
top_wrap_PRE    := $(TB_CASES) dv/tests/cases/top_wrap/case.json $(call TB_DIR,top_wrap)
top_wrap_ARGS   := +test=stream +case=$(call TB_DIR,top_wrap) +truncated_count=0 +seed=18 \
                  +lpddr5_seed=18 +lpddr5_stall=20

# Zero-DM filter, channel mask and clipping. The run stops at 14 blocks, once
# the last record has left.
top_zero_dm_TOP    := $(TB_TOP)
top_zero_dm_FILES  := $(TB_FILES)
top_zero_dm_RTL    := $(TB_RTL)
top_zero_dm_SIZE   := reduced
top_zero_dm_PARAMS := 
top_zero_dm_PRE    := $(TB_CASES) dv/tests/cases/top_zero_dm/case.json $(call TB_DIR,top_zero_dm)
top_zero_dm_ARGS   := +test=stream +case=$(call TB_DIR,top_zero_dm) +truncated_count=0 +seed=19 \
                  +lpddr5_seed=19 +lpddr5_stall=20

# The build without the zero-DM filter
top_no_zero_dm_TOP    := $(TB_TOP)
top_no_zero_dm_FILES  := $(TB_FILES)
top_no_zero_dm_RTL    := $(TB_RTL)
top_no_zero_dm_SIZE   := reduced
top_no_zero_dm_PARAMS := -GENABLE_ZERO_DM=0
top_no_zero_dm_PRE    := $(TB_CASES) dv/tests/cases/top_no_zero_dm/case.json $(call TB_DIR,top_no_zero_dm)
top_no_zero_dm_ARGS   := +test=stream +case=$(call TB_DIR,top_no_zero_dm) +truncated_count=0 +seed=20 \
                  +lpddr5_seed=20 +lpddr5_stall=20

# The build without the coincidence unit
top_no_coincidence_TOP    := $(TB_TOP)
top_no_coincidence_FILES  := $(TB_FILES)
top_no_coincidence_RTL    := $(TB_RTL)
top_no_coincidence_SIZE   := reduced
top_no_coincidence_PARAMS := -GENABLE_COINCIDENCE=0
top_no_coincidence_PRE    := $(TB_CASES) dv/tests/cases/top_pulses/case.json $(call TB_DIR,top_no_coincidence) \
                             --no-coincidence
top_no_coincidence_ARGS   := +test=stream +case=$(call TB_DIR,top_no_coincidence) +truncated_count=0 +seed=21 \
                  +lpddr5_seed=21 +lpddr5_stall=20

# -----------------------------------------------------------------------------
# Coincidence veto and trigger messages
# -----------------------------------------------------------------------------
TOP_TESTS += top_coi_pulse top_coi_rfi top_coi_boundary top_coi_holdoff top_coi_backpressure top_coi_deadline \
             top_coi_reset top_coi_descriptor

# A dispersed pulse in one beam passes the veto and triggers
top_coi_pulse_TOP   := $(TB_TOP)
top_coi_pulse_FILES := $(TB_FILES)
top_coi_pulse_RTL   := $(TB_RTL)
top_coi_pulse_PRE   := $(TB_CASES) dv/tests/cases/top_coi_pulse/case.json $(call TB_DIR,top_coi_pulse)
top_coi_pulse_ARGS  := +test=stream +case=$(call TB_DIR,top_coi_pulse) +truncated_count=0 +seed=41 \
                       +lpddr5_seed=41 +lpddr5_stall=20

# Interference at one time and trial in all four beams is vetoed everywhere
top_coi_rfi_TOP   := $(TB_TOP)
top_coi_rfi_FILES := $(TB_FILES)
top_coi_rfi_RTL   := $(TB_RTL)
top_coi_rfi_PRE   := $(TB_CASES) dv/tests/cases/top_coi_rfi/case.json $(call TB_DIR,top_coi_rfi)
top_coi_rfi_ARGS  := +test=stream +case=$(call TB_DIR,top_coi_rfi) +truncated_count=0 +seed=42 \
                     +lpddr5_seed=42 +lpddr5_stall=20

# Interference from spectrum 156 to 163, across a block boundary, strongest in beam 0
top_coi_boundary_TOP   := $(TB_TOP)
top_coi_boundary_FILES := $(TB_FILES)
top_coi_boundary_RTL   := $(TB_RTL)
top_coi_boundary_PRE   := $(TB_CASES) dv/tests/cases/top_coi_boundary/case.json $(call TB_DIR,top_coi_boundary)
top_coi_boundary_ARGS  := +test=stream +case=$(call TB_DIR,top_coi_boundary) +truncated_count=0 +seed=43 \
                          +lpddr5_seed=43 +lpddr5_stall=20

# Holdoff of 100 spectra: the second pulse of beam 2 is held off, beam 3 is not
top_coi_holdoff_TOP   := $(TB_TOP)
top_coi_holdoff_FILES := $(TB_FILES)
top_coi_holdoff_RTL   := $(TB_RTL)
top_coi_holdoff_PRE   := $(TB_CASES) dv/tests/cases/top_coi_holdoff/case.json $(call TB_DIR,top_coi_holdoff)
top_coi_holdoff_ARGS  := +test=stream +case=$(call TB_DIR,top_coi_holdoff) +truncated_count=0 +seed=44 \
                         +lpddr5_seed=44 +lpddr5_stall=20

# TREADY held low for the whole run: four messages wait, two are dropped and
# counted, and every record still reaches the host ring
top_coi_backpressure_TOP   := $(TB_TOP)
top_coi_backpressure_FILES := $(TB_FILES)
top_coi_backpressure_RTL   := $(TB_RTL)
top_coi_backpressure_PRE   := $(TB_CASES) dv/tests/cases/top_coi_backpressure/case.json \
                              $(call TB_DIR,top_coi_backpressure)
top_coi_backpressure_ARGS  := +test=stream +case=$(call TB_DIR,top_coi_backpressure) +truncated_count=0 \
                              +trigger_stall=1 +seed=45 +lpddr5_seed=45 +lpddr5_stall=20

# Beam 3 silent for 128 spectra and never declared lost: the blocks it holds
# up are decided at a deadline of 3,000 cycles
top_coi_deadline_TOP   := $(TB_TOP)
top_coi_deadline_FILES := $(TB_FILES)
top_coi_deadline_RTL   := $(TB_RTL)
top_coi_deadline_PRE   := $(TB_CASES) dv/tests/cases/top_coi_deadline/case.json $(call TB_DIR,top_coi_deadline)
top_coi_deadline_ARGS  := +test=stream +case=$(call TB_DIR,top_coi_deadline) +truncated_count=0 \
                          +nonzero_unit=9 +nonzero_id=8 +seed=46 +lpddr5_seed=46 +lpddr5_stall=20

# Core reset with a trigger message half sent, then case b on the fresh core
top_coi_reset_TOP   := $(TB_TOP)
top_coi_reset_FILES := $(TB_FILES)
top_coi_reset_RTL   := $(TB_RTL)
top_coi_reset_PRE   := $(TB_CASES) dv/tests/cases/top_coi_reset/case_a.json $(call TB_DIR,top_coi_reset)/a \
                       && $(TB_CASES) dv/tests/cases/top_coi_reset/case_b.json $(call TB_DIR,top_coi_reset)/b
top_coi_reset_ARGS  := +test=reset_trigger +case=$(call TB_DIR,top_coi_reset)/a \
                       +case_b=$(call TB_DIR,top_coi_reset)/b +seed=47 +lpddr5_seed=47 +lpddr5_stall=20

# Double-bit error in the descriptor of beam 2, block 6, placed while the
# stream is held before beam 3's last packet of that block: the beam-block is
# forced and its record lost, and the later pulse of beam 2 still triggers.
# The block must match the case file (first_seq 0).
top_coi_descriptor_TOP   := $(TB_TOP)
top_coi_descriptor_FILES := $(TB_FILES)
top_coi_descriptor_RTL   := $(TB_RTL)
top_coi_descriptor_PRE   := $(TB_CASES) dv/tests/cases/top_coi_descriptor/case.json \
                            $(call TB_DIR,top_coi_descriptor)
top_coi_descriptor_ARGS  := +test=stream +case=$(call TB_DIR,top_coi_descriptor) +truncated_count=0 \
                            +descriptor_block=6 +seed=48 +lpddr5_seed=48 +lpddr5_stall=20

# Double-bit errors in the coincidence map: beam 1's peak cell of block 6,
# placed before the block's marks (rewritten as DAMAGED), and beam 2's peak
# cell of block 7, placed once its record waits for beam 3 to finish block 8
# (+descriptor_block). Both records get COUNT_UNKNOWN and no trigger, and the
# later pulses of beams 1 and 2 trigger as usual.
TOP_TESTS += top_coi_map top_coi_record_lost top_coi_chain_error

top_coi_map_TOP   := $(TB_TOP)
top_coi_map_FILES := $(TB_FILES)
top_coi_map_RTL   := $(TB_RTL)
top_coi_map_PRE   := $(TB_CASES) dv/tests/cases/top_coi_map/case.json $(call TB_DIR,top_coi_map)
top_coi_map_ARGS  := +test=stream +case=$(call TB_DIR,top_coi_map) +truncated_count=0 \
                     +descriptor_block=8 +seed=49 +lpddr5_seed=49 +lpddr5_stall=20

# Double-bit error in the record queue word of beam 2's pulse record (peak in
# block 6), placed while it waits for beam 3 to finish block 7: the record and
# its trigger are lost, counted and logged, and beam 1's record of the same
# block leaves untouched
top_coi_record_lost_TOP   := $(TB_TOP)
top_coi_record_lost_FILES := $(TB_FILES)
top_coi_record_lost_RTL   := $(TB_RTL)
top_coi_record_lost_PRE   := $(TB_CASES) dv/tests/cases/top_coi_record_lost/case.json \
                             $(call TB_DIR,top_coi_record_lost)
top_coi_record_lost_ARGS  := +test=stream +case=$(call TB_DIR,top_coi_record_lost) +truncated_count=0 \
                             +descriptor_block=7 +seed=50 +lpddr5_seed=50 +lpddr5_stall=20

# Double-bit errors in the map cell and the chain table entry of beam 2's
# continuation (peak in block 8), placed while it waits for beam 3 to finish
# block 9: the map_read entry is logged, the chain_read entry of the same
# record is not and counts in LOG_OVERFLOW, and both errors are counted
top_coi_chain_error_TOP   := $(TB_TOP)
top_coi_chain_error_FILES := $(TB_FILES)
top_coi_chain_error_RTL   := $(TB_RTL)
top_coi_chain_error_PRE   := $(TB_CASES) dv/tests/cases/top_coi_chain_error/case.json \
                             $(call TB_DIR,top_coi_chain_error)
top_coi_chain_error_ARGS  := +test=stream +case=$(call TB_DIR,top_coi_chain_error) +truncated_count=0 \
                             +descriptor_block=9 +seed=51 +lpddr5_seed=51 +lpddr5_stall=20

# -----------------------------------------------------------------------------
# Trigger latency at the full-load pace (make latency, outside CI)
# -----------------------------------------------------------------------------
# Throughput size (full per-beam geometry, 4 beams) at the widest band, one
# packet every 400 mac_clk cycles (360 idle after each 40-beat frame), which
# is the full chip's 250 M channel-samples/s. The pulse in beam 0 ends at
# spectrum 96, the first of block 3, so its cluster closes at the end of
# block 4. Frame 1,536 is beam 0's packet of channels 0-255 (the band's low
# edge) of spectrum 96, and frame 2,547 is beam 0's last packet of spectrum
# 159, which completes block 4. The ring settings are the model's at this size.
latency_TOP   := $(TB_TOP)
latency_FILES := $(TB_FILES)
latency_RTL   := rtl/pmt_throughput.f rtl/pmt_checkers.f
latency_SIZE  := throughput
latency_PRE   := $(TB_CASES) dv/tests/cases/latency/case.json $(call TB_DIR,latency)
latency_ARGS  := +test=latency +case=$(call TB_DIR,latency) +truncated_count=0 +trigger_ready=100 +seed=51 \
                 +lpddr5_seed=51 +lpddr5_stall=20 +max_cycles=4000000 +latency_start_frame=1536 \
                 +latency_block_frame=2547 +input_ring_base=0 +subband_ring_base=100000 +ring_blocks=72
test-latency: export TEST_TIMEOUT := 7200

# -----------------------------------------------------------------------------
# DRAM error responses
# -----------------------------------------------------------------------------
TOP_TESTS += top_dram_read_error top_dram_write_error top_dram_timeout top_dram_fatal

# SLVERR and DECERR on stage-1 tile reads of beam 1 and on stage-2 window reads
# of beam 2; beams 0 and 3 must match the fault-free run
top_dram_read_error_TOP   := $(TB_TOP)
top_dram_read_error_FILES := $(TB_FILES)
top_dram_read_error_RTL   := $(TB_RTL)
top_dram_read_error_SIZE  := reduced
top_dram_read_error_PRE   := $(TB_CASES) dv/tests/cases/top_dram_read_error/case.json $(call TB_DIR,top_dram_read_error)
top_dram_read_error_ARGS  := +test=stream +case=$(call TB_DIR,top_dram_read_error) +truncated_count=0 +seed=31 \
                             +lpddr5_seed=31 +lpddr5_stall=20 \
                             +lpddr5_faults=$(call TB_DIR,top_dram_read_error)/dram_faults.txt

# SLVERR and DECERR on input-ring writes of beam 1 and on subband-ring writes of
# beam 3; beams 0 and 2 must match the fault-free run
top_dram_write_error_TOP   := $(TB_TOP)
top_dram_write_error_FILES := $(TB_FILES)
top_dram_write_error_RTL   := $(TB_RTL)
top_dram_write_error_SIZE  := reduced
top_dram_write_error_PRE   := $(TB_CASES) dv/tests/cases/top_dram_write_error/case.json \
                              $(call TB_DIR,top_dram_write_error)
top_dram_write_error_ARGS  := +test=stream +case=$(call TB_DIR,top_dram_write_error) +truncated_count=0 +seed=32 \
                              +lpddr5_seed=32 +lpddr5_stall=20 \
                              +lpddr5_faults=$(call TB_DIR,top_dram_write_error)/dram_faults.txt

# A tile read of beam 1 answered 6,000 cycles late (timeout 4,000): timeout, quarantine of
# ID 2, late responses counted in, recovery
top_dram_timeout_TOP   := $(TB_TOP)
top_dram_timeout_FILES := $(TB_FILES)
top_dram_timeout_RTL   := $(TB_RTL)
top_dram_timeout_SIZE  := reduced
top_dram_timeout_PRE   := $(TB_CASES) dv/tests/cases/top_dram_timeout/case.json $(call TB_DIR,top_dram_timeout)
top_dram_timeout_ARGS  := +test=stream +case=$(call TB_DIR,top_dram_timeout) +truncated_count=0 +seed=34 \
                          +lpddr5_seed=34 +lpddr5_stall=20 \
                          +lpddr5_faults=$(call TB_DIR,top_dram_timeout)/dram_faults.txt

# A tile read of beam 2 never answered: timeout, second timeout, fatal state;
# records that peak two blocks before it must all arrive
top_dram_fatal_TOP   := $(TB_TOP)
top_dram_fatal_FILES := $(TB_FILES)
top_dram_fatal_RTL   := $(TB_RTL)
top_dram_fatal_SIZE  := reduced
top_dram_fatal_PRE   := $(TB_CASES) dv/tests/cases/top_dram_fatal/case.json $(call TB_DIR,top_dram_fatal)
top_dram_fatal_ARGS  := +test=stream +case=$(call TB_DIR,top_dram_fatal) +truncated_count=0 +seed=35 \
                        +lpddr5_seed=35 +lpddr5_stall=20 \
                        +lpddr5_faults=$(call TB_DIR,top_dram_fatal)/dram_faults.txt

# Timeouts on the window-read and write IDs
TOP_TESTS += top_dram_timeout_window top_dram_fatal_window top_dram_timeout_series top_dram_fatal_series \
             top_dram_timeout_input

# A window read of beam 2 answered 6,000 cycles late (timeout 4,000): ID 3 quarantined, the 16 bursts
# outstanding fail, late responses counted in, recovery; beams 0, 1 and 3 must match the fault-free run
top_dram_timeout_window_TOP   := $(TB_TOP)
top_dram_timeout_window_FILES := $(TB_FILES)
top_dram_timeout_window_RTL   := $(TB_RTL)
top_dram_timeout_window_SIZE  := reduced
top_dram_timeout_window_PRE   := $(TB_CASES) dv/tests/cases/top_dram_timeout_window/case.json \
                                 $(call TB_DIR,top_dram_timeout_window)
top_dram_timeout_window_ARGS  := +test=stream +case=$(call TB_DIR,top_dram_timeout_window) +truncated_count=0 \
                                 +seed=38 +lpddr5_seed=38 +lpddr5_stall=20 \
                                 +lpddr5_faults=$(call TB_DIR,top_dram_timeout_window)/dram_faults.txt

# A window read of beam 1 never answered: timeout, second timeout, fatal state
top_dram_fatal_window_TOP   := $(TB_TOP)
top_dram_fatal_window_FILES := $(TB_FILES)
top_dram_fatal_window_RTL   := $(TB_RTL)
top_dram_fatal_window_SIZE  := reduced
top_dram_fatal_window_PRE   := $(TB_CASES) dv/tests/cases/top_dram_fatal_window/case.json \
                               $(call TB_DIR,top_dram_fatal_window)
top_dram_fatal_window_ARGS  := +test=stream +case=$(call TB_DIR,top_dram_fatal_window) +truncated_count=0 \
                               +seed=39 +lpddr5_seed=39 +lpddr5_stall=20 \
                               +lpddr5_faults=$(call TB_DIR,top_dram_fatal_window)/dram_faults.txt

# A series write of beam 3 answered 7,000 cycles late: ID 1 quarantined, 16 writes fail and spoil the
# block's subband slot; beams 0 to 2 must match the fault-free run. A write ID's timer restarts on
# each W beat, so the first timeout comes 4,000 cycles after the sixteenth burst, and the delay puts
# the late response after it but before a second, fatal, timeout.
top_dram_timeout_series_TOP   := $(TB_TOP)
top_dram_timeout_series_FILES := $(TB_FILES)
top_dram_timeout_series_RTL   := $(TB_RTL)
top_dram_timeout_series_SIZE  := reduced
top_dram_timeout_series_PRE   := $(TB_CASES) dv/tests/cases/top_dram_timeout_series/case.json \
                                 $(call TB_DIR,top_dram_timeout_series)
top_dram_timeout_series_ARGS  := +test=stream +case=$(call TB_DIR,top_dram_timeout_series) +truncated_count=0 \
                                 +seed=40 +lpddr5_seed=40 +lpddr5_stall=20 \
                                 +lpddr5_faults=$(call TB_DIR,top_dram_timeout_series)/dram_faults.txt

# A series write of beam 2 never answered: timeout, second timeout, fatal state
top_dram_fatal_series_TOP   := $(TB_TOP)
top_dram_fatal_series_FILES := $(TB_FILES)
top_dram_fatal_series_RTL   := $(TB_RTL)
top_dram_fatal_series_SIZE  := reduced
top_dram_fatal_series_PRE   := $(TB_CASES) dv/tests/cases/top_dram_fatal_series/case.json \
                               $(call TB_DIR,top_dram_fatal_series)
top_dram_fatal_series_ARGS  := +test=stream +case=$(call TB_DIR,top_dram_fatal_series) +truncated_count=0 \
                               +seed=58 +lpddr5_seed=58 +lpddr5_stall=20 \
                               +lpddr5_faults=$(call TB_DIR,top_dram_fatal_series)/dram_faults.txt

# An input-ring write of beam 0 answered 8,400 cycles late: ID 0 quarantined, the 16 spectra outstanding
# (four of every beam) fail and spoil their input slots. The sixteenth burst leaves about 2,400 cycles
# after the first, and the delay is chosen as for top_dram_timeout_series.
top_dram_timeout_input_TOP   := $(TB_TOP)
top_dram_timeout_input_FILES := $(TB_FILES)
top_dram_timeout_input_RTL   := $(TB_RTL)
top_dram_timeout_input_SIZE  := reduced
top_dram_timeout_input_PRE   := $(TB_CASES) dv/tests/cases/top_dram_timeout_input/case.json \
                                $(call TB_DIR,top_dram_timeout_input)
top_dram_timeout_input_ARGS  := +test=stream +case=$(call TB_DIR,top_dram_timeout_input) +truncated_count=0 \
                                +seed=41 +lpddr5_seed=41 +lpddr5_stall=20 \
                                +lpddr5_faults=$(call TB_DIR,top_dram_timeout_input)/dram_faults.txt

# Sixteen input-ring bursts, four of every beam, whose last W beat the LPDDR5 model holds for
# 250 cycles (timeout 174): ID 0 times out while the next spectrum waits for the write channel,
# and that spectrum must wait until the held burst's late response has returned the ID to service.
# Frames are paced 140 cycles apart, so that the next spectrum is decided before the timeout.
# The LPDDR5 model serves the two read IDs with equal chances, because its default choice can
# keep a window read waiting past so short a timeout.
TOP_TESTS += top_dram_timeout_decided
top_dram_timeout_decided_TOP   := $(TB_TOP)
top_dram_timeout_decided_FILES := $(TB_FILES)
top_dram_timeout_decided_RTL   := $(TB_RTL)
top_dram_timeout_decided_SIZE  := reduced
top_dram_timeout_decided_PRE   := $(TB_CASES) dv/tests/cases/top_dram_timeout_decided/case.json \
                                  $(call TB_DIR,top_dram_timeout_decided)
top_dram_timeout_decided_ARGS  := +test=stream +case=$(call TB_DIR,top_dram_timeout_decided) \
                                  +truncated_count=0 +seed=81 +lpddr5_seed=81 +lpddr5_stall=20 +lpddr5_fair_reads \
                                  +lpddr5_faults=$(call TB_DIR,top_dram_timeout_decided)/dram_faults.txt

# Input-ring slots of beams 1 and 3 are bad from block X-3 to X, and those of
# beams 0 and 2 from X-2 to X, for X = 7, 11 and 15, by SLVERR in windows of
# two spectra and by one ID-0 timeout (block 10, 16 bursts, timeout 4,000). The
# first tile-1 read of beams 0 and 2 in block X reads the good slot of X-3 and
# is answered 1,700 to 2,450 cycles late, so that tile 0 is released while the
# invalid answers of tile 1 leave, and these run on into the invalid answers of
# the next beam's tile 0 without a gap. INVALID_READS of every beam is held to
# the model.
TOP_TESTS += top_dram_invalid_reads
top_dram_invalid_reads_TOP   := $(TB_TOP)
top_dram_invalid_reads_FILES := $(TB_FILES)
top_dram_invalid_reads_RTL   := $(TB_RTL)
top_dram_invalid_reads_SIZE  := reduced
top_dram_invalid_reads_PRE   := $(TB_CASES) dv/tests/cases/top_dram_invalid_reads/case.json \
                                $(call TB_DIR,top_dram_invalid_reads)
top_dram_invalid_reads_ARGS  := +test=stream +case=$(call TB_DIR,top_dram_invalid_reads) +truncated_count=0 \
                                +seed=82 +lpddr5_seed=82 +lpddr5_stall=20 \
                                +lpddr5_faults=$(call TB_DIR,top_dram_invalid_reads)/dram_faults.txt

# -----------------------------------------------------------------------------
# ECC errors in working SRAM
# -----------------------------------------------------------------------------
TOP_TESTS += top_ecc_working top_ecc_scrub top_ecc_reorder top_ecc_control top_ecc_scrub_control top_overrun \
             top_queue_faults top_queue_both

# Double-bit errors in every word of the normalization statistics (block 4),
# the boxcar history (block 6) and the boxcar statistics (block 8)
top_ecc_working_TOP   := $(TB_TOP)
top_ecc_working_FILES := $(TB_FILES)
top_ecc_working_RTL   := $(TB_RTL)
top_ecc_working_SIZE  := reduced
top_ecc_working_PRE   := $(TB_CASES) dv/tests/cases/top_ecc_working/case.json $(call TB_DIR,top_ecc_working)
top_ecc_working_ARGS  := +test=stream +case=$(call TB_DIR,top_ecc_working) +truncated_count=0 +seed=36 \
                         +lpddr5_seed=36 +lpddr5_stall=20

# Single-bit errors in every word of two statistics RAMs, corrected by the
# scrubber and counted per port
top_ecc_scrub_TOP   := $(TB_TOP)
top_ecc_scrub_FILES := $(TB_FILES)
top_ecc_scrub_RTL   := $(TB_RTL)
top_ecc_scrub_SIZE  := reduced
top_ecc_scrub_PRE   := $(TB_CASES) dv/tests/cases/top_ecc_scrub/case.json $(call TB_DIR,top_ecc_scrub)
top_ecc_scrub_ARGS  := +test=stream +case=$(call TB_DIR,top_ecc_scrub) +truncated_count=0 +seed=37 \
                       +lpddr5_seed=37 +lpddr5_stall=20

# Double-bit errors in single words, written while the stream is held before block 6
TOP_TESTS += top_ecc_plan top_ecc_delay top_ecc_tile top_ecc_window top_ecc_beam

# Plan entry 0x80 (level 1 of subband 0) in both copies, so tile 0 of every later beam-block is
# invalid, and entry 0x2c0 in its second copy only, repaired from the first
top_ecc_plan_TOP   := $(TB_TOP)
top_ecc_plan_FILES := $(TB_FILES)
top_ecc_plan_RTL   := $(TB_RTL)
top_ecc_plan_SIZE  := reduced
top_ecc_plan_PRE   := $(TB_CASES) dv/tests/cases/top_ecc_plan/case.json $(call TB_DIR,top_ecc_plan)
top_ecc_plan_ARGS  := +test=stream +case=$(call TB_DIR,top_ecc_plan) +truncated_count=0 +seed=52 \
                      +lpddr5_seed=52 +lpddr5_stall=20

# Delay-table offsets of group 4, subband 3 in both copies (group 4 invalid from then on) and of
# group 9, subband 1 in the first copy only (repaired)
top_ecc_delay_TOP   := $(TB_TOP)
top_ecc_delay_FILES := $(TB_FILES)
top_ecc_delay_RTL   := $(TB_RTL)
top_ecc_delay_SIZE  := reduced
top_ecc_delay_PRE   := $(TB_CASES) dv/tests/cases/top_ecc_delay/case.json $(call TB_DIR,top_ecc_delay)
top_ecc_delay_ARGS  := +test=stream +case=$(call TB_DIR,top_ecc_delay) +truncated_count=0 +seed=53 \
                       +lpddr5_seed=53 +lpddr5_stall=20

# One tile-buffer word of beam 1, block 9 (tile 0, subband 0, the block's last spectrum), corrupted
# after its write: tile 0 of that beam-block is invalid, and beams 0, 2 and 3 match the fault-free run
top_ecc_tile_TOP   := $(TB_TOP)
top_ecc_tile_FILES := $(TB_FILES)
top_ecc_tile_RTL   := $(TB_RTL)
top_ecc_tile_SIZE  := reduced
top_ecc_tile_PRE   := $(TB_CASES) dv/tests/cases/top_ecc_tile/case.json $(call TB_DIR,top_ecc_tile)
top_ecc_tile_ARGS  := +test=stream +case=$(call TB_DIR,top_ecc_tile) +truncated_count=0 +seed=57 \
                      +lpddr5_seed=57 +lpddr5_stall=20 +tile_fault=$(call TB_DIR,top_ecc_tile)/tile_fault.txt

# One window-cache word of beam 2, block 8, group 4, subband 3, corrupted after its write: that
# group of that beam-block is invalid, and beams 0, 1 and 3 match the fault-free run
top_ecc_window_TOP   := $(TB_TOP)
top_ecc_window_FILES := $(TB_FILES)
top_ecc_window_RTL   := $(TB_RTL)
top_ecc_window_SIZE  := reduced
top_ecc_window_PRE   := $(TB_CASES) dv/tests/cases/top_ecc_window/case.json $(call TB_DIR,top_ecc_window)
top_ecc_window_ARGS  := +test=stream +case=$(call TB_DIR,top_ecc_window) +truncated_count=0 +seed=54 \
                        +lpddr5_seed=54 +lpddr5_stall=20 +window_fault=$(call TB_DIR,top_ecc_window)/window_fault.txt

# One word each: normalization statistics of beam 1 (channels 0 and 1), boxcar history of beam 2
# (trial 30, previous beam-block) and boxcar statistics of beam 3 (trial 90); beam 0 matches the
# fault-free run
top_ecc_beam_TOP   := $(TB_TOP)
top_ecc_beam_FILES := $(TB_FILES)
top_ecc_beam_RTL   := $(TB_RTL)
top_ecc_beam_SIZE  := reduced
top_ecc_beam_PRE   := $(TB_CASES) dv/tests/cases/top_ecc_beam/case.json $(call TB_DIR,top_ecc_beam)
top_ecc_beam_ARGS  := +test=stream +case=$(call TB_DIR,top_ecc_beam) +truncated_count=0 +seed=55 \
                      +lpddr5_seed=55 +lpddr5_stall=20

# Double-bit errors while the stream runs: pool word 5 of beam 1's spectrum 140,
# the queue entry of beam 2's spectrum 208 (behind a lost spectrum 200, so the
# entry waits in the queue) and the queue copy alone of beam 3's spectrum 268
# (behind a lost 260); beams 0 and 3 must match the fault-free run
top_ecc_reorder_TOP   := $(TB_TOP)
top_ecc_reorder_FILES := $(TB_FILES)
top_ecc_reorder_RTL   := $(TB_RTL)
top_ecc_reorder_SIZE  := reduced
top_ecc_reorder_PRE   := $(TB_CASES) dv/tests/cases/top_ecc_reorder/case.json $(call TB_DIR,top_ecc_reorder)
top_ecc_reorder_ARGS  := +test=stream +case=$(call TB_DIR,top_ecc_reorder) +truncated_count=0 +seed=61 \
                         +lpddr5_seed=61 +lpddr5_stall=20

# Double-bit errors in the saved cluster slot of beam 1's open cluster (block 6)
# and in the word of pmt_sb2's block counter of beam 2 (block 8)
top_ecc_control_TOP   := $(TB_TOP)
top_ecc_control_FILES := $(TB_FILES)
top_ecc_control_RTL   := $(TB_RTL)
top_ecc_control_SIZE  := reduced
top_ecc_control_PRE   := $(TB_CASES) dv/tests/cases/top_ecc_control/case.json $(call TB_DIR,top_ecc_control)
top_ecc_control_ARGS  := +test=stream +case=$(call TB_DIR,top_ecc_control) +truncated_count=0 +seed=62 \
                         +lpddr5_seed=62 +lpddr5_stall=20

# Single-bit errors in every word of the reorder RAMs, the cluster table and
# pmt_sb2's counter bank, corrected by the scrubber and counted per port
top_ecc_scrub_control_TOP   := $(TB_TOP)
top_ecc_scrub_control_FILES := $(TB_FILES)
top_ecc_scrub_control_RTL   := $(TB_RTL)
top_ecc_scrub_control_SIZE  := reduced
top_ecc_scrub_control_PRE   := $(TB_CASES) dv/tests/cases/top_ecc_scrub_control/case.json \
                               $(call TB_DIR,top_ecc_scrub_control)
top_ecc_scrub_control_ARGS  := +test=stream +case=$(call TB_DIR,top_ecc_scrub_control) +truncated_count=0 \
                               +seed=63 +lpddr5_seed=63 +lpddr5_stall=20

# Pool overrun: every beam loses spectra 128 to 191, and the LPDDR5 model
# stalls every channel from spectrum 192 until the stream is held before 224.
# pmt_nrm takes flagged slots until the input ring stops it, and the buffers
# of the spectra from 192 on stay in the data queue, so all 68 are held by
# spectrum 209 of beam 0 and every later packet of the stall overruns. The
# response timeout is raised to 65,535 cycles to outlast the stall.
top_overrun_TOP   := $(TB_TOP)
top_overrun_FILES := $(TB_FILES)
top_overrun_RTL   := $(TB_RTL)
top_overrun_SIZE  := reduced
top_overrun_PRE   := $(TB_CASES) dv/tests/cases/top_overrun/case.json $(call TB_DIR,top_overrun)
top_overrun_ARGS  := +test=stream +case=$(call TB_DIR,top_overrun) +truncated_count=0 +seed=64 \
                     +lpddr5_seed=64 +lpddr5_stall=20 +max_cycles=8000000

# Twelve queue entries corrupted in turn, three per beam, each behind a lost
# spectrum of its beam, at the full-load pace with no pause, then a spectrum
# lost on every beam, which holds 60 buffers in the windows: no packet may
# overrun, so every dropped entry's buffer has come back
top_queue_faults_TOP   := $(TB_TOP)
top_queue_faults_FILES := $(TB_FILES)
top_queue_faults_RTL   := $(TB_RTL)
top_queue_faults_SIZE  := reduced
top_queue_faults_PRE   := $(TB_CASES) dv/tests/cases/top_queue_faults/case.json $(call TB_DIR,top_queue_faults)
top_queue_faults_ARGS  := +test=stream +case=$(call TB_DIR,top_queue_faults) +truncated_count=0 +seed=65 \
                          +lpddr5_seed=65 +lpddr5_stall=20

# Both copies of the queue entry of beam 2's spectrum 208 corrupted (behind a
# lost 200), then beam 2 silent from 216 for 96 spectra: its slot 208 leaves
# flagged, the repair releases the buffer, the beam is declared lost and
# rejoins at 320, and beams 0, 1 and 3 match the fault-free run
top_queue_both_TOP   := $(TB_TOP)
top_queue_both_FILES := $(TB_FILES)
top_queue_both_RTL   := $(TB_RTL)
top_queue_both_SIZE  := reduced
top_queue_both_PRE   := $(TB_CASES) dv/tests/cases/top_queue_both/case.json $(call TB_DIR,top_queue_both)
top_queue_both_ARGS  := +test=stream +case=$(call TB_DIR,top_queue_both) +truncated_count=0 +seed=66 \
                        +lpddr5_seed=66 +lpddr5_stall=20

# -----------------------------------------------------------------------------
# Host ring full
# -----------------------------------------------------------------------------
TOP_TESTS += top_ring_full

# A candidate storm (2-sigma threshold, one-bin cluster gaps) into a ring of
# four entries; drops are checked against the records that reach the ring.
# Records dropped at the end of the storm never arrive, so the run ends after
# 50,000 cycles without a record instead of 150,000.
RING_DROP_QUIET := 50000
top_ring_full_TOP   := $(TB_TOP)
top_ring_full_FILES := $(TB_FILES)
top_ring_full_RTL   := $(TB_RTL)
top_ring_full_SIZE  := reduced
top_ring_full_PRE   := $(TB_CASES) dv/tests/cases/top_ring_full/case.json $(call TB_DIR,top_ring_full)
top_ring_full_ARGS  := +test=stream +case=$(call TB_DIR,top_ring_full) +truncated_count=0 +seed=33 \
                       +lpddr5_seed=33 +lpddr5_stall=20 +ring_drops=1 +quiet_cycles=$(RING_DROP_QUIET)

# Five blocks of noise at a candidate threshold of 1.56 sigma with cluster gaps 0
# and no trigger, so that every beam-block closes up to 16 clusters and a block
# releases about 30 records at once. The host takes every write at once and
# answers it within 2 to 10 cycles, and the ring of 4,096 entries never fills,
# so every record must reach it.
TOP_TESTS += top_coi_record_burst
top_coi_record_burst_TOP   := $(TB_TOP)
top_coi_record_burst_FILES := $(TB_FILES)
top_coi_record_burst_RTL   := $(TB_RTL)
top_coi_record_burst_SIZE  := reduced
top_coi_record_burst_PRE   := $(TB_CASES) dv/tests/cases/top_coi_record_burst/case.json \
                              $(call TB_DIR,top_coi_record_burst)
top_coi_record_burst_ARGS  := +test=stream +case=$(call TB_DIR,top_coi_record_burst) +truncated_count=0 \
                              +seed=91 +lpddr5_seed=91 +lpddr5_stall=20 +host_stall=0 +host_b_delay_min=2 \
                              +host_b_delay_max=10

# -----------------------------------------------------------------------------
# Corner cases of the requirements
# -----------------------------------------------------------------------------
TOP_TESTS += top_wrap_burst top_burst_boundary top_masked top_ecc_window_storm

# A window-cache word of beam 2, block 6, corrupted during the candidate storm of top_ring_full,
# which fills the host ring
top_ecc_window_storm_TOP   := $(TB_TOP)
top_ecc_window_storm_FILES := $(TB_FILES)
top_ecc_window_storm_RTL   := $(TB_RTL)
top_ecc_window_storm_SIZE  := reduced
top_ecc_window_storm_PRE   := $(TB_CASES) dv/tests/cases/top_ecc_window_storm/case.json \
                              $(call TB_DIR,top_ecc_window_storm)
top_ecc_window_storm_ARGS  := +test=stream +case=$(call TB_DIR,top_ecc_window_storm) +truncated_count=0 \
                              +seed=56 +lpddr5_seed=56 +lpddr5_stall=20 +ring_drops=1 \
                              +quiet_cycles=$(RING_DROP_QUIET) \
                              +window_fault=$(call TB_DIR,top_ecc_window_storm)/window_fault.txt

# Sequence wrap inside a 40-spectrum loss burst on beam 1 and a 12-spectrum burst on
# every beam
top_wrap_burst_TOP   := $(TB_TOP)
top_wrap_burst_FILES := $(TB_FILES)
top_wrap_burst_RTL   := $(TB_RTL)
top_wrap_burst_SIZE  := reduced
top_wrap_burst_PRE   := $(TB_CASES) dv/tests/cases/top_wrap_burst/case.json $(call TB_DIR,top_wrap_burst)
top_wrap_burst_ARGS  := +test=stream +case=$(call TB_DIR,top_wrap_burst) +truncated_count=0 +seed=44 \
                     +lpddr5_seed=44 +lpddr5_stall=20

# Loss bursts across the block boundaries at spectra 160 (beam 2) and 320 (every beam)
top_burst_boundary_TOP   := $(TB_TOP)
top_burst_boundary_FILES := $(TB_FILES)
top_burst_boundary_RTL   := $(TB_RTL)
top_burst_boundary_SIZE  := reduced
top_burst_boundary_PRE   := $(TB_CASES) dv/tests/cases/top_burst_boundary/case.json $(call TB_DIR,top_burst_boundary)
top_burst_boundary_ARGS  := +test=stream +case=$(call TB_DIR,top_burst_boundary) +truncated_count=0 +seed=45 \
                         +lpddr5_seed=45 +lpddr5_stall=20

# Every channel masked from block 6 by a commit, zero-DM on, pulses before and after
top_masked_TOP   := $(TB_TOP)
top_masked_FILES := $(TB_FILES)
top_masked_RTL   := $(TB_RTL)
top_masked_SIZE  := reduced
top_masked_PRE   := $(TB_CASES) dv/tests/cases/top_masked/case.json $(call TB_DIR,top_masked)
top_masked_ARGS  := +test=stream +case=$(call TB_DIR,top_masked) +truncated_count=0 +seed=43 \
                 +lpddr5_seed=43 +lpddr5_stall=20

# A pulse at the maximum delay (trial 127) on beam 1 whose stage-2 sum at block 16
# reads the subband ring from slot 9 to slot 15 and then slot 0; the window bursts
# at the wrap are printed and checked. The run stops at 18 blocks, the first
# length at which the model gives that pulse its record.
TOP_TESTS += top_ring_wrap
top_ring_wrap_TOP   := $(TB_TOP)
top_ring_wrap_FILES := $(TB_FILES)
top_ring_wrap_RTL   := $(TB_RTL)
top_ring_wrap_SIZE  := reduced
top_ring_wrap_PRE   := $(TB_CASES) dv/tests/cases/top_ring_wrap/case.json $(call TB_DIR,top_ring_wrap)
top_ring_wrap_ARGS  := +test=stream +case=$(call TB_DIR,top_ring_wrap) +truncated_count=0 +seed=71 \
                       +lpddr5_seed=71 +lpddr5_stall=20 +ring_watch=$(call TB_DIR,top_ring_wrap)/ring_watch.txt

# -----------------------------------------------------------------------------
# Configuration changes in mid-run
# -----------------------------------------------------------------------------
TOP_TESTS += top_commit_threshold top_commit_band top_commit_passed top_commit_flip

# Candidate threshold raised to 24 sigma from block 8, pulses on both sides of the
# boundary
top_commit_threshold_TOP   := $(TB_TOP)
top_commit_threshold_FILES := $(TB_FILES)
top_commit_threshold_RTL   := $(TB_RTL)
top_commit_threshold_SIZE  := reduced
top_commit_threshold_PRE   := $(TB_CASES) dv/tests/cases/top_commit_threshold/case.json $(call TB_DIR,top_commit_threshold)
top_commit_threshold_ARGS  := +test=stream +case=$(call TB_DIR,top_commit_threshold) +truncated_count=0 +seed=41 \
                           +lpddr5_seed=41 +lpddr5_stall=20

# Band changed to 1,150-1,450 MHz from block 8 with new tables and a new epoch
top_commit_band_TOP   := $(TB_TOP)
top_commit_band_FILES := $(TB_FILES)
top_commit_band_RTL   := $(TB_RTL)
top_commit_band_SIZE  := reduced
top_commit_band_PRE   := $(TB_CASES) dv/tests/cases/top_commit_band/case.json $(call TB_DIR,top_commit_band)
top_commit_band_ARGS  := +test=stream +case=$(call TB_DIR,top_commit_band) +truncated_count=0 +seed=42 \
                      +lpddr5_seed=42 +lpddr5_stall=20

# Plan and delay tables of the 1,150-1,450 MHz band and a mask of channels 0
# to 31 committed with a new epoch from block 1, written while the stream is
# held before spectrum 40, after every beam has sent its slot 32. Block 2 is
# the first block of the new bank and starts an epoch on every beam. The rest
# of block 1 keeps the old bank, so beam 1's pulse at spectrum 58 is normalized
# without the mask, which its record's valid fraction and S/N show.
top_commit_passed_TOP   := $(TB_TOP)
top_commit_passed_FILES := $(TB_FILES)
top_commit_passed_RTL   := $(TB_RTL)
top_commit_passed_SIZE  := reduced
top_commit_passed_PRE   := $(TB_CASES) dv/tests/cases/top_commit_passed/case.json $(call TB_DIR,top_commit_passed)
top_commit_passed_ARGS  := +test=stream +case=$(call TB_DIR,top_commit_passed) +truncated_count=0 +seed=75 \
                           +lpddr5_seed=75 +lpddr5_stall=20

# Channels 0 to 63 masked in bank 0, committed from block 2 with its tables
# loaded while the stream is held before spectrum 56. START is written once
# the stream runs again, and the commit state is read until the flip, which
# must come after the packet of beam 3 at spectrum 64 and within the next
# spectrum. Beam 1's pulse in block 1 keeps every channel and beam 2's in
# block 2 loses a quarter of them (valid fraction 192). The run stops at 4
# blocks, once beam 2's record has left.
top_commit_flip_TOP   := $(TB_TOP)
top_commit_flip_FILES := $(TB_FILES)
top_commit_flip_RTL   := $(TB_RTL)
top_commit_flip_SIZE  := reduced
top_commit_flip_PRE   := $(TB_CASES) dv/tests/cases/top_commit_flip/case.json $(call TB_DIR,top_commit_flip)
top_commit_flip_ARGS  := +test=stream +case=$(call TB_DIR,top_commit_flip) +truncated_count=0 +seed=77 \
                         +lpddr5_seed=77 +lpddr5_stall=20

# -----------------------------------------------------------------------------
# Quorum of the reorder time base
# -----------------------------------------------------------------------------
TOP_TESTS += top_quorum

# ROB_RESYNC_BEAMS of 2, 3 and 4 in turn, each on a fresh core. Beams Q - 1 to
# 3 fall silent from spectrum 8, and the stream is held for 2,000 cycles
# after 8 further spectra of the live beams, during which the silent beams
# pass their timeout of 3,000 cycles. The time base then follows the Q - 1
# live beams, and a pulse of beam 0 at spectrum 100 gives its record. The
# list at the end of this file appends the MAC rate flag to the last command
# only, so the first two carry it here.
top_quorum_TOP   := $(TB_TOP)
top_quorum_FILES := $(TB_FILES)
top_quorum_RTL   := $(TB_RTL)
top_quorum_SIZE  := reduced
top_quorum_PRE   := $(TB_CASES) dv/tests/cases/top_quorum/case_2.json $(call TB_DIR,top_quorum)/q2 --mac-at-core-rate \
                    && $(TB_CASES) dv/tests/cases/top_quorum/case_3.json $(call TB_DIR,top_quorum)/q3 \
                    --mac-at-core-rate && $(TB_CASES) dv/tests/cases/top_quorum/case_4.json $(call TB_DIR,top_quorum)/q4
top_quorum_ARGS  := +test=sequence +case=$(call TB_DIR,top_quorum)/q2 +case_b=$(call TB_DIR,top_quorum)/q3 \
                    +case_c=$(call TB_DIR,top_quorum)/q4 +truncated_count=0 +seed=76 +lpddr5_seed=76 +lpddr5_stall=20

TOP_TESTS += top_rob_lost_ahead top_rob_quorum_fall

# Quorum 2 and a timeout of 10,000 cycles. Every beam sends spectra 0 to 7,
# beam 0 goes on to 15, and the stream is held until beams 1 to 3 are lost.
# Beam 0 then sends 16 to 63 with a pulse at 24, and after each of its first
# four packets lost beam 2 sends one of 72 to 75. Beam 2's packets are AHEAD
# and move no time base, so beam 0 loses none.
top_rob_lost_ahead_TOP   := $(TB_TOP)
top_rob_lost_ahead_FILES := $(TB_FILES)
top_rob_lost_ahead_RTL   := $(TB_RTL)
top_rob_lost_ahead_SIZE  := reduced
top_rob_lost_ahead_PRE   := $(TB_CASES) dv/tests/cases/top_rob_lost_ahead/case.json $(call TB_DIR,top_rob_lost_ahead)
top_rob_lost_ahead_ARGS  := +test=stream +case=$(call TB_DIR,top_rob_lost_ahead) +truncated_count=0 +seed=79 \
                            +lpddr5_seed=79 +lpddr5_stall=20

# Quorum 3 with beams 2 and 3 silent from spectrum 8, then quorum 4 with beam
# 3 silent, each on a fresh core with a timeout of 16,000 cycles. The live
# beams send 8 to 26, of which 24 to 26 are AHEAD, and the stream is held
# until the silent beams are lost. Beam 0's packet of spectrum 27 comes first
# and is written, because T moves to 26, which every live beam has reached.
top_rob_quorum_fall_TOP   := $(TB_TOP)
top_rob_quorum_fall_FILES := $(TB_FILES)
top_rob_quorum_fall_RTL   := $(TB_RTL)
top_rob_quorum_fall_SIZE  := reduced
top_rob_quorum_fall_PRE   := $(TB_CASES) dv/tests/cases/top_rob_quorum_fall/case_3.json \
                             $(call TB_DIR,top_rob_quorum_fall)/q3 --mac-at-core-rate \
                             && $(TB_CASES) dv/tests/cases/top_rob_quorum_fall/case_4.json \
                             $(call TB_DIR,top_rob_quorum_fall)/q4
top_rob_quorum_fall_ARGS  := +test=sequence +case=$(call TB_DIR,top_rob_quorum_fall)/q3 \
                             +case_b=$(call TB_DIR,top_rob_quorum_fall)/q4 +truncated_count=0 +seed=80 \
                             +lpddr5_seed=80 +lpddr5_stall=20

# -----------------------------------------------------------------------------
# Outage of every beam with a slipped beam
# -----------------------------------------------------------------------------
TOP_TESTS += top_rob_outage_slip top_rob_slipped_first top_rob_resync_overlap

# Every beam sends spectra 0 to 15, and the stream is held past the timeout of
# 10,000 cycles. Beam 0 comes back first at 43 and starts its rejoin, and the
# others follow within the same spectrum: at quorum 2 beam 2 50 spectra ahead,
# at quorum 3 beam 1 35 ahead. The slipped beam's packets are AHEAD, except at
# quorum 3 its first, which is OUTSIDE because only beam 0 carries the time
# base yet. Every other beam is written from R = 64 with an epoch start there,
# including beam 0, whose epoch start at 0 is still unsent when its rejoin
# begins.
top_rob_outage_slip_TOP   := $(TB_TOP)
top_rob_outage_slip_FILES := $(TB_FILES)
top_rob_outage_slip_RTL   := $(TB_RTL)
top_rob_outage_slip_SIZE  := reduced
top_rob_outage_slip_PRE   := $(TB_CASES) dv/tests/cases/top_rob_outage_slip/case_2.json \
                             $(call TB_DIR,top_rob_outage_slip)/q2 --mac-at-core-rate \
                             && $(TB_CASES) dv/tests/cases/top_rob_outage_slip/case_3.json \
                             $(call TB_DIR,top_rob_outage_slip)/q3
top_rob_outage_slip_ARGS  := +test=sequence +case=$(call TB_DIR,top_rob_outage_slip)/q2 \
                             +case_b=$(call TB_DIR,top_rob_outage_slip)/q3 +truncated_count=0 +seed=85 \
                             +lpddr5_seed=85 +lpddr5_stall=20

# Quorum 4 and then 3 on a fresh core, a timeout of 4,000 cycles and one
# packet every 615 cycles. Every beam sends 0 to 15, and the stream is held
# until every beam is lost. The beams then send in the order 1, 2, 3, 0 within
# each spectrum, beams 0, 2 and 3 from 33 on and beam 1 31 and 35 spectra ahead
# of them. Beam 1's first packet sets a provisional time base, and beams 2 and
# 3 are OUTSIDE behind their heads and resynchronize the stream at 64. Beams 0,
# 2 and 3 stay alive through their LATE packets before 64 and are written from
# 64 on, while beam 1 is AHEAD once more than a window past them. At quorum 4
# beam 1 comes back at the block boundary 64 and is live at once, so its slot
# 64 starts an epoch in both the old epoch and the new one.
top_rob_slipped_first_TOP   := $(TB_TOP)
top_rob_slipped_first_FILES := $(TB_FILES)
top_rob_slipped_first_RTL   := $(TB_RTL)
top_rob_slipped_first_SIZE  := reduced
top_rob_slipped_first_PRE   := $(TB_CASES) dv/tests/cases/top_rob_slipped_first/case_4.json \
                               $(call TB_DIR,top_rob_slipped_first)/q4 --mac-at-core-rate \
                               && $(TB_CASES) dv/tests/cases/top_rob_slipped_first/case_3.json \
                               $(call TB_DIR,top_rob_slipped_first)/q3
top_rob_slipped_first_ARGS  := +test=sequence +case=$(call TB_DIR,top_rob_slipped_first)/q4 \
                               +case_b=$(call TB_DIR,top_rob_slipped_first)/q3 +truncated_count=0 +seed=87 \
                               +lpddr5_seed=87 +lpddr5_stall=20

# The quorum 3 case of top_rob_slipped_first at a faster pace, with beam 1
# silent after its packet of spectrum 79. Beams 0, 2 and 3 reach 64 while
# slots 64 to 68 of the epoch that the resynchronization ended are still in
# their windows. Those slots must leave flagged and the packets must go into
# the new epoch's slots.
top_rob_resync_overlap_TOP   := $(TB_TOP)
top_rob_resync_overlap_FILES := $(TB_FILES)
top_rob_resync_overlap_RTL   := $(TB_RTL)
top_rob_resync_overlap_SIZE  := reduced
top_rob_resync_overlap_PRE   := $(TB_CASES) dv/tests/cases/top_rob_resync_overlap/case.json \
                                $(call TB_DIR,top_rob_resync_overlap)
top_rob_resync_overlap_ARGS  := +test=stream +case=$(call TB_DIR,top_rob_resync_overlap) +truncated_count=0 \
                                +seed=91 +lpddr5_seed=91 +lpddr5_stall=20

# -----------------------------------------------------------------------------
# Resets close together, bank release with the stream stopped, register faults
# -----------------------------------------------------------------------------
TOP_TESTS += top_reset_mac_twice top_bank_busy_stop top_bank_busy_resync top_config_faults top_ring_geometry

# MAC resets from frame 401 (beam 1, spectrum 100): at beat 12, two cycles
# after it and five cycles after that, each while TREADY is still low, and
# again once the first beat of frame 402 is taken, which cuts that frame. Frame
# 402 may be dropped before the parser sees it, so one or two truncated frames
# are counted. Then a core reset inside a MAC reset in frame 60 of stream b,
# and case c on the fresh core.
top_reset_mac_twice_TOP   := $(TB_TOP)
top_reset_mac_twice_FILES := $(TB_FILES)
top_reset_mac_twice_RTL   := $(TB_RTL)
top_reset_mac_twice_SIZE  := reduced
top_reset_mac_twice_PRE   := $(TB_CASES) dv/tests/cases/top_reset_mac_twice/case_a.json \
                             $(call TB_DIR,top_reset_mac_twice)/a --cut-frames 401,402 \
                             && $(TB_CASES) dv/tests/cases/top_reset_mac_twice/case_b.json \
                             $(call TB_DIR,top_reset_mac_twice)/b --no-records \
                             && $(TB_CASES) dv/tests/cases/top_reset_mac_twice/case_c.json \
                             $(call TB_DIR,top_reset_mac_twice)/c
top_reset_mac_twice_ARGS  := +test=reset_mac_twice +case=$(call TB_DIR,top_reset_mac_twice)/a \
                             +case_b=$(call TB_DIR,top_reset_mac_twice)/b +case_c=$(call TB_DIR,top_reset_mac_twice)/c \
                             +cut_frame=401 +cut_beat=12 +nested_frame=60 +truncated_count=1 +truncated_max=2 \
                             +truncated_info=1 +seed=72 +lpddr5_seed=72 +lpddr5_stall=20

# Threshold 12 sigma in bank 0 from block 6; the stream stops at spectrum 8 of
# block 6, where STATUS.BANK_BUSY must clear, and bank 1 is loaded again with
# 9 sigma and committed from block 8
top_bank_busy_stop_TOP   := $(TB_TOP)
top_bank_busy_stop_FILES := $(TB_FILES)
top_bank_busy_stop_RTL   := $(TB_RTL)
top_bank_busy_stop_SIZE  := reduced
top_bank_busy_stop_PRE   := $(TB_CASES) dv/tests/cases/top_bank_busy_stop/case.json $(call TB_DIR,top_bank_busy_stop)
top_bank_busy_stop_ARGS  := +test=stream +case=$(call TB_DIR,top_bank_busy_stop) +truncated_count=0 +seed=73 \
                            +lpddr5_seed=73 +lpddr5_stall=20

# Quorum of 4 and max_jump 32, frames at the full-load pace. Bank 0 is
# committed from block 3, and the stream twice jumps back to block 2 while the
# commit is pending: first with beam 3 left behind spectrum 96 while beams 0 to
# 2 finish block 3 under bank 0, then with beam 0 left behind while beams 1 to
# 3 do. Every beam has thus sent a beam-block of bank 0 before the third pass
# sends block 2 under bank 1 again. Once every beam has passed spectrum 96 the
# stream is held, and bank 1 is loaded again as soon as STATUS.BANK_BUSY is
# clear, each write expecting OKAY. The lock must hold until block 2 of the
# third pass has retired, or PLAN_BUSY and DELAY_BUSY reject the load.
top_bank_busy_resync_TOP   := $(TB_TOP)
top_bank_busy_resync_FILES := $(TB_FILES)
top_bank_busy_resync_RTL   := $(TB_RTL)
top_bank_busy_resync_SIZE  := reduced
top_bank_busy_resync_PRE   := $(TB_CASES) dv/tests/cases/top_bank_busy_resync/case.json \
                              $(call TB_DIR,top_bank_busy_resync)
top_bank_busy_resync_ARGS  := +test=stream +case=$(call TB_DIR,top_bank_busy_resync) +truncated_count=0 \
                              +seed=78 +lpddr5_seed=78 +lpddr5_stall=20

# Plan and delay loads of bank 1 that fail their seal, so blocks 0 to 4 run
# without tables, an illegal ring geometry before the first spectrum, two
# frames with a bad IPv4 header checksum and a source move of beam 2, then
# bank 0 committed from block 5 with a register write of the current bank,
# an unmapped write, a window write with three strobes, a window write and a
# second commit while the commit is pending
top_config_faults_TOP   := $(TB_TOP)
top_config_faults_FILES := $(TB_FILES)
top_config_faults_RTL   := $(TB_RTL)
top_config_faults_SIZE  := reduced
top_config_faults_PRE   := $(TB_CASES) dv/tests/cases/top_config_faults/case.json $(call TB_DIR,top_config_faults)
top_config_faults_ARGS  := +test=stream +case=$(call TB_DIR,top_config_faults) +truncated_count=0 +seed=74 \
                           +lpddr5_seed=74 +lpddr5_stall=20

# A subband ring of 17 slots, one past SUBBAND_RING_BLOCKS, written before the
# first spectrum and kept. Case a sends one block per beam: stage 1 has every
# series write rejected and stage 2 every window read refused by the guard, so
# no record comes. Case b, a pulse of beam 1 on the fresh core with the legal
# ring, gives its record.
top_ring_geometry_TOP   := $(TB_TOP)
top_ring_geometry_FILES := $(TB_FILES)
top_ring_geometry_RTL   := $(TB_RTL)
top_ring_geometry_SIZE  := reduced
top_ring_geometry_PRE   := $(TB_CASES) dv/tests/cases/top_ring_geometry/case_a.json \
                           $(call TB_DIR,top_ring_geometry)/a --no-records --mac-at-core-rate \
                           && $(TB_CASES) dv/tests/cases/top_ring_geometry/case_b.json \
                           $(call TB_DIR,top_ring_geometry)/b
top_ring_geometry_ARGS  := +test=sequence +case=$(call TB_DIR,top_ring_geometry)/a \
                           +case_b=$(call TB_DIR,top_ring_geometry)/b +truncated_count=0 +seed=77 \
                           +lpddr5_seed=77 +lpddr5_stall=20

# -----------------------------------------------------------------------------
# Long runs outside CI
# -----------------------------------------------------------------------------
# Full per-beam size at full load: 72 blocks of four beams with pulses across
# the trials and widths, host backpressure and LPDDR5 stalls. Records and
# counters are held to the model, and stage-2 busy is read from the MEASURE
# registers over the last six blocks, once the subband ring holds 64 blocks.
top_full_load_TOP   := $(TB_TOP)
top_full_load_FILES := $(TB_FILES)
top_full_load_RTL   := rtl/pmt_throughput.f rtl/pmt_checkers.f
top_full_load_SIZE  := throughput
top_full_load_PRE   := $(TB_CASES) dv/tests/cases/top_full_load/case.json $(call TB_DIR,top_full_load)
top_full_load_ARGS  := +test=throughput +case=$(call TB_DIR,top_full_load) +seed=31 +heavy=1 \
                       +lpddr5_seed=31 +lpddr5_stall=20 +measure_frame=33792 +max_cycles=20000000
test-top_full_load: export TEST_TIMEOUT := 28800

# The lossy case of robustness seeds 1 and 2 (1 % loss plus bursts up to 64),
# record for record against the model at the reduced size. Frames are paced at
# the full-load rate (one per 400 mac_clk cycles), because the model has no
# pool overrun: at 110 idle cycles seed 2 overran the pool on every beam.
ROBUSTNESS_CASE = python3 dv/model/pmt_robustness.py --first-seed $(2) --blocks 40 --frame-gap 360 \
                  --config '{\"candidate_threshold\": 640}' \
                  --write-case $(call TB_DIR,$(1))/case.json && $(TB_CASES) $(call TB_DIR,$(1))/case.json $(call TB_DIR,$(1))

define robustness_run
top_robustness_$(1)_TOP   := $(TB_TOP)
top_robustness_$(1)_FILES := $(TB_FILES)
top_robustness_$(1)_RTL   := $(TB_RTL)
top_robustness_$(1)_SIZE  := reduced
top_robustness_$(1)_PRE   := $(call ROBUSTNESS_CASE,top_robustness_$(1),$(1))
top_robustness_$(1)_ARGS  := +test=stream +case=$(call TB_DIR,top_robustness_$(1)) +seed=$(1) \
                             +lpddr5_seed=$(1) +lpddr5_stall=20 +max_cycles=40000000
test-top_robustness_$(1): export TEST_TIMEOUT := 14400
endef
$(foreach seed,1 2,$(eval $(call robustness_run,$(seed))))

.PHONY: robustness-rtl
robustness-rtl:
	@$(MAKE) --no-print-directory -k -j2 test-top_robustness_1 test-top_robustness_2

# -----------------------------------------------------------------------------
# Faults at the ports
# -----------------------------------------------------------------------------
TOP_TESTS += top_port_faults top_coi_chain_read

# Non-interacting faults in one run. The maximum delay is lowered to 7 blocks
# after the delay table is loaded, so group 15, subband 7 reads beyond the
# guard in every beam-block. Beam 1's first tile-1 read of block 5 is answered
# 27,000 cycles late within the response timeout, so that beam-block
# overruns. With the stream held before block 6 and the pipeline drained, the
# LPDDR5 model sends an R beat on ID 2 and a B beat on ID 1, which have
# nothing outstanding, and the spectrum-buffer word of beam 0's spectrum 192
# is corrupted after its first pass. The host port answers beam 2's first
# record with SLVERR and beam 3's second with DECERR.
top_port_faults_TOP   := $(TB_TOP)
top_port_faults_FILES := $(TB_FILES)
top_port_faults_RTL   := $(TB_RTL)
top_port_faults_SIZE  := reduced
top_port_faults_PRE   := $(TB_CASES) dv/tests/cases/top_port_faults/case.json $(call TB_DIR,top_port_faults)
top_port_faults_ARGS  := +test=stream +case=$(call TB_DIR,top_port_faults) +truncated_count=0 +seed=73 \
                         +lpddr5_seed=73 +lpddr5_stall=20 \
                         +lpddr5_faults=$(call TB_DIR,top_port_faults)/dram_faults.txt \
                         +host_faults=$(call TB_DIR,top_port_faults)/host_faults.txt

# A double-bit error in the chain table entry of beam 2's continuation (peak in
# block 8) alone, placed while it waits for beam 3 to finish block 9: the
# continuation, stronger than its head, loses its trigger message, and the
# chain_read entry is logged
top_coi_chain_read_TOP   := $(TB_TOP)
top_coi_chain_read_FILES := $(TB_FILES)
top_coi_chain_read_RTL   := $(TB_RTL)
top_coi_chain_read_SIZE  := reduced
top_coi_chain_read_PRE   := $(TB_CASES) dv/tests/cases/top_coi_chain_read/case.json \
                            $(call TB_DIR,top_coi_chain_read)
top_coi_chain_read_ARGS  := +test=stream +case=$(call TB_DIR,top_coi_chain_read) +truncated_count=0 \
                            +descriptor_block=9 +seed=74 +lpddr5_seed=74 +lpddr5_stall=20

# -----------------------------------------------------------------------------
# MAC clock rate
# -----------------------------------------------------------------------------
# Most cases run the MAC clock on the core clock's edges, which saves about a
# fifth of their CPU. The flagship stream, the reset cases and the long runs
# keep the real 390.625 MHz, so that the crossing runs at an uneven ratio.
REAL_MAC_TESTS := top_pulses top_reset_mac top_reset_core top_reset_mac_twice top_coi_reset top_full_load
$(foreach test,$(filter-out $(REAL_MAC_TESTS),$(TOP_TESTS)), \
  $(eval $(test)_ARGS += +mac_at_core_rate) $(eval $(test)_PRE := $$($(test)_PRE) --mac-at-core-rate))
