# =============================================================================
# tests.mk : unit tests of stage-1 dedispersion
# =============================================================================

SB1_RTL   := rtl/pmt_common.f rtl/pmt_common_checkers.f rtl/sb1/pmt_sb1.f rtl/checkers/pmt_sb1_checkers.f
SB1_FILES := dv/unit/sb1/tb_sb1.sv

UNIT_TESTS += sb1_basic sb1_invalid sb1_tables sb1_ecc sb1_reset

sb1_basic_TOP     := tb_sb1
sb1_basic_FILES   := $(SB1_FILES)
sb1_basic_RTL     := $(SB1_RTL)
sb1_basic_PRE     := python3 dv/unit/sb1/sb1_cases.py basic $(BUILD)/test/sb1_basic
sb1_basic_ARGS    := +dir=build/test/sb1_basic +scenario=basic

sb1_invalid_TOP   := tb_sb1
sb1_invalid_FILES := $(SB1_FILES)
sb1_invalid_RTL   := $(SB1_RTL)
sb1_invalid_PRE   := python3 dv/unit/sb1/sb1_cases.py invalid $(BUILD)/test/sb1_invalid
sb1_invalid_ARGS  := +dir=build/test/sb1_invalid +scenario=invalid

sb1_tables_TOP    := tb_sb1
sb1_tables_FILES  := $(SB1_FILES)
sb1_tables_RTL    := $(SB1_RTL)
sb1_tables_PRE    := python3 dv/unit/sb1/sb1_cases.py tables $(BUILD)/test/sb1_tables
sb1_tables_ARGS   := +dir=build/test/sb1_tables +scenario=tables

sb1_ecc_TOP       := tb_sb1
sb1_ecc_FILES     := $(SB1_FILES)
sb1_ecc_RTL       := $(SB1_RTL)
sb1_ecc_PRE       := python3 dv/unit/sb1/sb1_cases.py ecc $(BUILD)/test/sb1_ecc
sb1_ecc_ARGS      := +dir=build/test/sb1_ecc +scenario=ecc

sb1_reset_TOP     := tb_sb1
sb1_reset_FILES   := $(SB1_FILES)
sb1_reset_RTL     := $(SB1_RTL)
sb1_reset_PRE     := python3 dv/unit/sb1/sb1_cases.py reset $(BUILD)/test/sb1_reset
sb1_reset_ARGS    := +dir=build/test/sb1_reset +scenario=reset

# Series writes held back until the block overruns its compute time
UNIT_TESTS += sb1_overrun

sb1_overrun_TOP   := tb_sb1
sb1_overrun_FILES := $(SB1_FILES)
sb1_overrun_RTL   := $(SB1_RTL)
sb1_overrun_PRE   := python3 dv/unit/sb1/sb1_cases.py overrun $(BUILD)/test/sb1_overrun
sb1_overrun_ARGS  := +dir=build/test/sb1_overrun +scenario=overrun

# Double-bit error in both copies of one plan word
UNIT_TESTS += sb1_ecc_both

sb1_ecc_both_TOP   := tb_sb1
sb1_ecc_both_FILES := $(SB1_FILES)
sb1_ecc_both_RTL   := $(SB1_RTL)
sb1_ecc_both_PRE   := python3 dv/unit/sb1/sb1_cases.py ecc_both $(BUILD)/test/sb1_ecc_both
sb1_ecc_both_ARGS  := +dir=build/test/sb1_ecc_both +scenario=ecc_both

# Double-bit error in a loaded tile buffer: the whole tile is invalid
UNIT_TESTS += sb1_tile_ecc

sb1_tile_ecc_TOP   := tb_sb1
sb1_tile_ecc_FILES := $(SB1_FILES)
sb1_tile_ecc_RTL   := $(SB1_RTL)
sb1_tile_ecc_PRE   := python3 dv/unit/sb1/sb1_cases.py tile_ecc $(BUILD)/test/sb1_tile_ecc
sb1_tile_ecc_ARGS  := +dir=build/test/sb1_tile_ecc +scenario=tile_ecc

# Plan reads past their sources: short histories, leaf indices from 32 up, a
# level-1 entry a row short
UNIT_TESTS += sb1_edges

sb1_edges_TOP     := tb_sb1
sb1_edges_FILES   := $(SB1_FILES)
sb1_edges_RTL     := $(SB1_RTL)
sb1_edges_PRE     := python3 dv/unit/sb1/sb1_cases.py edges $(BUILD)/test/sb1_edges
sb1_edges_ARGS    := +dir=build/test/sb1_edges +scenario=edges

# Single-bit errors in all 32 tile copies, corrected and counted by the scrub
UNIT_TESTS += sb1_tile_scrub

sb1_tile_scrub_TOP   := tb_sb1
sb1_tile_scrub_FILES := $(SB1_FILES)
sb1_tile_scrub_RTL   := $(SB1_RTL)
sb1_tile_scrub_PRE   := python3 dv/unit/sb1/sb1_cases.py basic $(BUILD)/test/sb1_tile_scrub
sb1_tile_scrub_ARGS  := +dir=build/test/sb1_tile_scrub +scenario=tile_scrub

# Single-bit errors in all 32 work-buffer copies of one word, corrected and
# counted by the shared scrub walker
UNIT_TESTS += sb1_work_scrub

sb1_work_scrub_TOP   := tb_sb1
sb1_work_scrub_FILES := $(SB1_FILES)
sb1_work_scrub_RTL   := $(SB1_RTL)
sb1_work_scrub_PRE   := python3 dv/unit/sb1/sb1_cases.py basic $(BUILD)/test/sb1_work_scrub
sb1_work_scrub_ARGS  := +dir=build/test/sb1_work_scrub +scenario=work_scrub

# Single-bit error in a series queue word, corrected on its way out and counted
UNIT_TESTS += sb1_queue_ecc

sb1_queue_ecc_TOP   := tb_sb1
sb1_queue_ecc_FILES := $(SB1_FILES)
sb1_queue_ecc_RTL   := $(SB1_RTL)
sb1_queue_ecc_PRE   := python3 dv/unit/sb1/sb1_cases.py basic $(BUILD)/test/sb1_queue_ecc
sb1_queue_ecc_ARGS  := +dir=build/test/sb1_queue_ecc +scenario=queue_ecc

# Invalid reads of four beams streamed back to back while the count port is
# busy, with the counts checked per beam
UNIT_TESTS += sb1_invalid_beams

sb1_invalid_beams_TOP   := tb_sb1
sb1_invalid_beams_FILES := $(SB1_FILES)
sb1_invalid_beams_RTL   := $(SB1_RTL)
sb1_invalid_beams_PRE   := python3 dv/unit/sb1/sb1_cases.py invalid_beams $(BUILD)/test/sb1_invalid_beams
sb1_invalid_beams_ARGS  := +dir=build/test/sb1_invalid_beams +scenario=invalid_beams

# Invalid reads of four beams answered without a gap while plan words are
# written outside a load at the register block's pace, with every increment
# checked
UNIT_TESTS += sb1_invalid_stream

sb1_invalid_stream_TOP   := tb_sb1
sb1_invalid_stream_FILES := $(SB1_FILES)
sb1_invalid_stream_RTL   := $(SB1_RTL)
sb1_invalid_stream_PRE   := python3 dv/unit/sb1/sb1_cases.py invalid_beams $(BUILD)/test/sb1_invalid_stream
sb1_invalid_stream_ARGS  := +dir=build/test/sb1_invalid_stream +scenario=invalid_stream

# Done tokens of one beam held and then taken back to back behind a rejected
# table write, with the blocks counted per beam
UNIT_TESTS += sb1_done_held

sb1_done_held_TOP   := tb_sb1
sb1_done_held_FILES := $(SB1_FILES)
sb1_done_held_RTL   := $(SB1_RTL)
sb1_done_held_PRE   := python3 dv/unit/sb1/sb1_cases.py done_held $(BUILD)/test/sb1_done_held
sb1_done_held_ARGS  := +dir=build/test/sb1_done_held +scenario=done_held
