# =============================================================================
# tests.mk : unit tests of the boxcar unit
# =============================================================================

BOX_RTL := rtl/pmt_common.f rtl/pmt_common_checkers.f rtl/box/pmt_box.f rtl/box/pmt_box_checkers.f

UNIT_TESTS += box_basic box_fraction box_ecc box_reset box_throughput

box_basic_TOP      := tb_box
box_basic_FILES    := dv/unit/box/tb_box.sv
box_basic_RTL      := $(BOX_RTL)
box_basic_PRE      := python3 dv/unit/box/box_model.py basic $(BUILD)/test/box_basic
box_basic_ARGS     := +dir=build/test/box_basic +scrub

box_fraction_TOP   := tb_box
box_fraction_FILES := dv/unit/box/tb_box.sv
box_fraction_RTL   := $(BOX_RTL)
box_fraction_PRE   := python3 dv/unit/box/box_model.py fraction $(BUILD)/test/box_fraction
box_fraction_ARGS  := +dir=build/test/box_fraction

box_ecc_TOP        := tb_box
box_ecc_FILES      := dv/unit/box/tb_box.sv
box_ecc_RTL        := $(BOX_RTL)
box_ecc_PRE        := python3 dv/unit/box/box_model.py ecc $(BUILD)/test/box_ecc
box_ecc_ARGS       := +dir=build/test/box_ecc

box_reset_TOP      := tb_box
box_reset_FILES    := dv/unit/box/tb_box.sv
box_reset_RTL      := $(BOX_RTL)
box_reset_PRE      := python3 dv/unit/box/box_model.py reset $(BUILD)/test/box_reset
box_reset_ARGS     := +dir=build/test/box_reset

box_throughput_TOP   := tb_box
box_throughput_FILES := dv/unit/box/tb_box.sv
box_throughput_RTL   := $(BOX_RTL)
box_throughput_PRE   := python3 dv/unit/box/box_model.py fraction $(BUILD)/test/box_throughput
box_throughput_ARGS  := +dir=build/test/box_throughput +full_rate

UNIT_TESTS += box_full

box_full_TOP   := tb_box
box_full_FILES := dv/unit/box/tb_box.sv
box_full_RTL   := $(BOX_RTL)
box_full_SIZE  := full
box_full_PRE   := python3 dv/unit/box/box_model.py full $(BUILD)/test/box_full
box_full_ARGS  := +dir=build/test/box_full

# Log port held: the unit goes on with two entries queued and holds sample 0 with three
UNIT_TESTS += box_log_hold

box_log_hold_TOP   := tb_box
box_log_hold_FILES := dv/unit/box/tb_box.sv
box_log_hold_RTL   := $(BOX_RTL)
box_log_hold_PRE   := python3 dv/unit/box/box_model.py log_hold $(BUILD)/test/box_log_hold
box_log_hold_ARGS  := +dir=build/test/box_log_hold
