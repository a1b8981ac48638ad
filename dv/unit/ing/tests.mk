# =============================================================================
# tests.mk : ingest unit tests
# =============================================================================

UNIT_TESTS += ing_frames

ing_frames_TOP   := tb_ing
ing_frames_FILES := dv/unit/ing/tb_ing.sv
ing_frames_SIZE  := reduced
ing_frames_RTL   := rtl/pmt_common.f rtl/pmt_common_checkers.f rtl/ing/pmt_ing.f rtl/checkers/pmt_ing_checkers.f
ing_frames_PRE   := python3 dv/unit/ing/make_cases.py $(BUILD)/test/ing_frames --seed 1 --random 150
ing_frames_ARGS  := +cases=$(BUILD)/test/ing_frames

UNIT_TESTS += ing_random

ing_random_TOP   := tb_ing
ing_random_FILES := dv/unit/ing/tb_ing.sv
ing_random_SIZE  := reduced
ing_random_RTL   := $(ing_frames_RTL)
ing_random_PRE   := python3 dv/unit/ing/make_cases.py $(BUILD)/test/ing_random --seed 7 --random 800
ing_random_ARGS  := +cases=$(BUILD)/test/ing_random

UNIT_TESTS += ing_channel_blocks

ing_channel_blocks_TOP   := tb_ing
ing_channel_blocks_FILES := dv/unit/ing/tb_ing.sv
ing_channel_blocks_SIZE  := throughput
ing_channel_blocks_RTL   := $(ing_frames_RTL)
ing_channel_blocks_PRE   := python3 dv/unit/ing/make_cases.py $(BUILD)/test/ing_channel_blocks --seed 3 --random 300 --blocks 4
ing_channel_blocks_ARGS  := +cases=$(BUILD)/test/ing_channel_blocks
