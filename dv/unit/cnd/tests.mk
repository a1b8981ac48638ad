# =============================================================================
# tests.mk : unit tests of the clustering unit
# =============================================================================

CND_RTL := rtl/pmt_common.f rtl/pmt_common_checkers.f rtl/cnd/pmt_cnd.f rtl/cnd/pmt_cnd_checkers.f
CND_FILES := +incdir+dv/unit/cnd dv/unit/cnd/tb_cnd.sv

UNIT_TESTS += cnd_basic cnd_smear cnd_storm cnd_ecc

cnd_basic_TOP   := tb_cnd
cnd_basic_FILES := $(CND_FILES)
cnd_basic_RTL   := $(CND_RTL)
cnd_basic_PRE   := python3 dv/unit/cnd/cnd_model.py basic $(BUILD)/test/cnd_basic
cnd_basic_ARGS  := +dir=build/test/cnd_basic +scrub

cnd_smear_TOP   := tb_cnd
cnd_smear_FILES := $(CND_FILES)
cnd_smear_RTL   := $(CND_RTL)
cnd_smear_PRE   := python3 dv/unit/cnd/cnd_model.py smear $(BUILD)/test/cnd_smear
cnd_smear_ARGS  := +dir=build/test/cnd_smear

cnd_storm_TOP   := tb_cnd
cnd_storm_FILES := $(CND_FILES)
cnd_storm_RTL   := $(CND_RTL)
cnd_storm_PRE   := python3 dv/unit/cnd/cnd_model.py storm $(BUILD)/test/cnd_storm
cnd_storm_ARGS  := +dir=build/test/cnd_storm

cnd_ecc_TOP     := tb_cnd
cnd_ecc_FILES   := $(CND_FILES)
cnd_ecc_RTL     := $(CND_RTL)
cnd_ecc_PRE     := python3 dv/unit/cnd/cnd_model.py ecc $(BUILD)/test/cnd_ecc
cnd_ecc_ARGS    := +dir=build/test/cnd_ecc

UNIT_TESTS += cnd_reset cnd_throughput

cnd_reset_TOP   := tb_cnd
cnd_reset_FILES := $(CND_FILES)
cnd_reset_RTL   := $(CND_RTL)
cnd_reset_PRE   := python3 dv/unit/cnd/cnd_model.py reset $(BUILD)/test/cnd_reset
cnd_reset_ARGS  := +dir=build/test/cnd_reset

cnd_throughput_TOP   := tb_cnd
cnd_throughput_FILES := $(CND_FILES)
cnd_throughput_RTL   := $(CND_RTL)
cnd_throughput_PRE   := python3 dv/unit/cnd/cnd_model.py basic $(BUILD)/test/cnd_throughput
cnd_throughput_ARGS  := +dir=build/test/cnd_throughput +full_rate

UNIT_TESTS += cnd_order

cnd_order_TOP   := tb_cnd
cnd_order_FILES := $(CND_FILES)
cnd_order_RTL   := $(CND_RTL)
cnd_order_PRE   := python3 dv/unit/cnd/cnd_model.py order $(BUILD)/test/cnd_order
cnd_order_ARGS  := +dir=build/test/cnd_order

UNIT_TESTS += detect_chain

detect_chain_TOP   := tb_detect_chain
detect_chain_FILES := +incdir+dv/unit/cnd dv/unit/cnd/tb_detect_chain.sv
detect_chain_RTL   := $(CND_RTL) rtl/box/pmt_box.f rtl/box/pmt_box_checkers.f
detect_chain_PRE   := python3 dv/unit/cnd/chain_model.py $(BUILD)/test/detect_chain
detect_chain_ARGS  := +dir=build/test/detect_chain +scrub

# Membership through the time gap on both sides of a cluster
UNIT_TESTS += cnd_gap

cnd_gap_TOP   := tb_cnd
cnd_gap_FILES := $(CND_FILES)
cnd_gap_RTL   := $(CND_RTL)
cnd_gap_PRE   := python3 dv/unit/cnd/cnd_model.py gap $(BUILD)/test/cnd_gap
cnd_gap_ARGS  := +dir=build/test/cnd_gap
