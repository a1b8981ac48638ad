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

# Pulses on a grid of trials and widths
top_grid_TOP    := $(TB_TOP)
top_grid_FILES  := $(TB_FILES)
top_grid_RTL    := $(TB_RTL)
top_grid_SIZE   := reduced
top_grid_PARAMS := 
top_grid_PRE    := $(TB_CASES) dv/tests/cases/top_grid/case.json $(call TB_DIR,top_grid)
top_grid_ARGS   := +test=stream +case=$(call TB_DIR,top_grid) +truncated_count=0 +seed=11 \
                  +lpddr5_seed=11 +lpddr5_stall=20

# Loss bursts of 17, 64 and 65 spectra on one beam and on all beams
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

# One beam running ahead of the others (time base quorum)
top_ahead_TOP    := $(TB_TOP)
top_ahead_FILES  := $(TB_FILES)
top_ahead_RTL    := $(TB_RTL)
top_ahead_SIZE   := reduced
top_ahead_PARAMS := 
top_ahead_PRE    := $(TB_CASES) dv/tests/cases/top_ahead/case.json $(call TB_DIR,top_ahead)
top_ahead_ARGS   := +test=stream +case=$(call TB_DIR,top_ahead) +truncated_count=0 +seed=15 \
                  +lpddr5_seed=15 +lpddr5_stall=20

# A link outage with one dead beam, then resync
top_outage_TOP    := $(TB_TOP)
top_outage_FILES  := $(TB_FILES)
top_outage_RTL    := $(TB_RTL)
top_outage_SIZE   := reduced
top_outage_PARAMS := 
top_outage_PRE    := $(TB_CASES) dv/tests/cases/top_outage/case.json $(call TB_DIR,top_outage)
top_outage_ARGS   := +test=stream +case=$(call TB_DIR,top_outage) +truncated_count=0 +seed=16 \
                  +lpddr5_seed=16 +lpddr5_stall=20

# A silent beam declared lost that returns
top_lost_TOP    := $(TB_TOP)
top_lost_FILES  := $(TB_FILES)
top_lost_RTL    := $(TB_RTL)
top_lost_SIZE   := reduced
top_lost_PARAMS := 
top_lost_PRE    := $(TB_CASES) dv/tests/cases/top_lost/case.json $(call TB_DIR,top_lost)
top_lost_ARGS   := +test=stream +case=$(call TB_DIR,top_lost) +truncated_count=0 +seed=17 \
                  +lpddr5_seed=17 +lpddr5_stall=20

# Sequence wrap inside the run
top_wrap_TOP    := $(TB_TOP)
top_wrap_FILES  := $(TB_FILES)
top_wrap_RTL    := $(TB_RTL)
top_wrap_SIZE   := reduced
top_wrap_PARAMS := 
top_wrap_PRE    := $(TB_CASES) dv/tests/cases/top_wrap/case.json $(call TB_DIR,top_wrap)
top_wrap_ARGS   := +test=stream +case=$(call TB_DIR,top_wrap) +truncated_count=0 +seed=18 \
                  +lpddr5_seed=18 +lpddr5_stall=20

# Zero-DM filter, channel mask and clipping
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

# -----------------------------------------------------------------------------
# ECC errors in working SRAM
# -----------------------------------------------------------------------------
TOP_TESTS += top_ecc_working top_ecc_scrub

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

# -----------------------------------------------------------------------------
# Host ring full
# -----------------------------------------------------------------------------
TOP_TESTS += top_ring_full

# A candidate storm (2-sigma threshold, one-bin cluster gaps) into a ring of
# four entries; drops are checked against the records that reach the ring
top_ring_full_TOP   := $(TB_TOP)
top_ring_full_FILES := $(TB_FILES)
top_ring_full_RTL   := $(TB_RTL)
top_ring_full_SIZE  := reduced
top_ring_full_PRE   := $(TB_CASES) dv/tests/cases/top_ring_full/case.json $(call TB_DIR,top_ring_full)
top_ring_full_ARGS  := +test=stream +case=$(call TB_DIR,top_ring_full) +truncated_count=0 +seed=33 \
                       +lpddr5_seed=33 +lpddr5_stall=20 +ring_drops=1

# -----------------------------------------------------------------------------
# Corner cases of the requirements
# -----------------------------------------------------------------------------
TOP_TESTS += top_wrap_burst top_burst_boundary top_masked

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

# -----------------------------------------------------------------------------
# Configuration changes in mid-run
# -----------------------------------------------------------------------------
TOP_TESTS += top_commit_threshold top_commit_band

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

# Known issue: after the double-bit error in every word of the boxcar history,
# the design opens beam 3's cluster with one more member (start 219) than the
# model (start 232); records and triggers otherwise match
KNOWN_ISSUES += top_ecc_working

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
# record for record against the model at the reduced size
ROBUSTNESS_CASE = python3 dv/model/pmt_robustness.py --first-seed $(2) --blocks 40 --frame-gap 110 \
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
