# =============================================================================
# tests.mk : unit tests of stage-2 dedispersion
# =============================================================================

SB2_RTL   := rtl/pmt_common.f rtl/pmt_common_checkers.f rtl/sb1/pmt_sb1.f rtl/sb2/pmt_sb2.f \
             rtl/checkers/pmt_sb1_checkers.f \
             rtl/checkers/pmt_sb2_checkers.f
SB2_FILES := dv/unit/sb2/tb_sb2.sv

UNIT_TESTS += sb2_basic sb2_invalid sb2_tables sb2_ecc sb2_reset

sb2_basic_TOP     := tb_sb2
sb2_basic_FILES   := $(SB2_FILES)
sb2_basic_RTL     := $(SB2_RTL)
sb2_basic_PRE     := python3 dv/unit/sb2/sb2_cases.py basic $(BUILD)/test/sb2_basic
sb2_basic_ARGS    := +dir=build/test/sb2_basic +scenario=basic

sb2_invalid_TOP   := tb_sb2
sb2_invalid_FILES := $(SB2_FILES)
sb2_invalid_RTL   := $(SB2_RTL)
sb2_invalid_PRE   := python3 dv/unit/sb2/sb2_cases.py invalid $(BUILD)/test/sb2_invalid
sb2_invalid_ARGS  := +dir=build/test/sb2_invalid +scenario=invalid

sb2_tables_TOP    := tb_sb2
sb2_tables_FILES  := $(SB2_FILES)
sb2_tables_RTL    := $(SB2_RTL)
sb2_tables_PRE    := python3 dv/unit/sb2/sb2_cases.py tables $(BUILD)/test/sb2_tables
sb2_tables_ARGS   := +dir=build/test/sb2_tables +scenario=tables

sb2_ecc_TOP       := tb_sb2
sb2_ecc_FILES     := $(SB2_FILES)
sb2_ecc_RTL       := $(SB2_RTL)
sb2_ecc_PRE       := python3 dv/unit/sb2/sb2_cases.py ecc $(BUILD)/test/sb2_ecc
sb2_ecc_ARGS      := +dir=build/test/sb2_ecc +scenario=ecc

sb2_reset_TOP     := tb_sb2
sb2_reset_FILES   := $(SB2_FILES)
sb2_reset_RTL     := $(SB2_RTL)
sb2_reset_PRE     := python3 dv/unit/sb2/sb2_cases.py reset $(BUILD)/test/sb2_reset
sb2_reset_ARGS    := +dir=build/test/sb2_reset +scenario=reset

# Full per-beam size, 200 ns window latency, blocks back to back
UNIT_TESTS += sb2_throughput

sb2_throughput_TOP   := tb_sb2
sb2_throughput_FILES := $(SB2_FILES)
sb2_throughput_RTL   := $(SB2_RTL)
sb2_throughput_SIZE  := throughput
sb2_throughput_PRE   := PMT_SIZE=full python3 dv/unit/sb2/sb2_cases.py throughput $(BUILD)/test/sb2_throughput
sb2_throughput_ARGS  := +dir=build/test/sb2_throughput +scenario=throughput

# Double-bit error in one copy and in both copies of a delay-table word
UNIT_TESTS += sb2_table_ecc sb2_table_ecc_both

sb2_table_ecc_TOP        := tb_sb2
sb2_table_ecc_FILES      := $(SB2_FILES)
sb2_table_ecc_RTL        := $(SB2_RTL)
sb2_table_ecc_PRE        := python3 dv/unit/sb2/sb2_cases.py table_ecc $(BUILD)/test/sb2_table_ecc
sb2_table_ecc_ARGS       := +dir=build/test/sb2_table_ecc +scenario=table_ecc

sb2_table_ecc_both_TOP   := tb_sb2
sb2_table_ecc_both_FILES := $(SB2_FILES)
sb2_table_ecc_both_RTL   := $(SB2_RTL)
sb2_table_ecc_both_PRE   := python3 dv/unit/sb2/sb2_cases.py table_ecc_both $(BUILD)/test/sb2_table_ecc_both
sb2_table_ecc_both_ARGS  := +dir=build/test/sb2_table_ecc_both +scenario=table_ecc_both

# Double-bit error in an accumulator word while its group sums
UNIT_TESTS += sb2_accumulator_ecc

sb2_accumulator_ecc_TOP   := tb_sb2
sb2_accumulator_ecc_FILES := $(SB2_FILES)
sb2_accumulator_ecc_RTL   := $(SB2_RTL)
sb2_accumulator_ecc_PRE   := python3 dv/unit/sb2/sb2_cases.py ecc $(BUILD)/test/sb2_accumulator_ecc
sb2_accumulator_ecc_ARGS  := +dir=build/test/sb2_accumulator_ecc +scenario=accumulator_ecc

# Single-bit errors in the idle accumulator buffer, corrected by the scrub
UNIT_TESTS += sb2_accumulator_scrub

sb2_accumulator_scrub_TOP   := tb_sb2
sb2_accumulator_scrub_FILES := $(SB2_FILES)
sb2_accumulator_scrub_RTL   := $(SB2_RTL)
sb2_accumulator_scrub_PRE   := python3 dv/unit/sb2/sb2_cases.py basic $(BUILD)/test/sb2_accumulator_scrub
sb2_accumulator_scrub_ARGS  := +dir=build/test/sb2_accumulator_scrub +scenario=accumulator_scrub

# Single-bit errors in the unused cache slot of the four cache RAMs, corrected
# and counted by the scrub
UNIT_TESTS += sb2_cache_scrub

sb2_cache_scrub_TOP   := tb_sb2
sb2_cache_scrub_FILES := $(SB2_FILES)
sb2_cache_scrub_RTL   := $(SB2_RTL)
sb2_cache_scrub_PRE   := python3 dv/unit/sb2/sb2_cases.py basic $(BUILD)/test/sb2_cache_scrub
sb2_cache_scrub_ARGS  := +dir=build/test/sb2_cache_scrub +scenario=cache_scrub

# Stuck bit in one cache word, which the scrub must step past
UNIT_TESTS += sb2_cache_stuck

sb2_cache_stuck_TOP   := tb_sb2
sb2_cache_stuck_FILES := $(SB2_FILES)
sb2_cache_stuck_RTL   := $(SB2_RTL)
sb2_cache_stuck_PRE   := python3 dv/unit/sb2/sb2_cases.py basic $(BUILD)/test/sb2_cache_stuck
sb2_cache_stuck_ARGS  := +dir=build/test/sb2_cache_stuck +scenario=cache_stuck

# Invalid window beats of four beams streamed back to back while the count port
# is busy, with the counts checked per beam
UNIT_TESTS += sb2_invalid_beams

sb2_invalid_beams_TOP   := tb_sb2
sb2_invalid_beams_FILES := $(SB2_FILES)
sb2_invalid_beams_RTL   := $(SB2_RTL)
sb2_invalid_beams_PRE   := python3 dv/unit/sb2/sb2_cases.py invalid_beams $(BUILD)/test/sb2_invalid_beams
sb2_invalid_beams_ARGS  := +dir=build/test/sb2_invalid_beams +scenario=invalid_beams
