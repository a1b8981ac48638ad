# =============================================================================
# tests.mk : end-to-end tests of pmt_top
# =============================================================================

TB_TOP   := tb_pmt_top
TB_RTL   := rtl/pmt_reduced.f rtl/pmt_checkers.f
TB_FILES := +incdir+dv/tb dv/common/pmt_lpddr5_model.sv dv/tb/pmt_tb_if.sv dv/tb/pmt_tb_pkg.sv \
            dv/tb/tb_pmt_top.sv
TB_CASES := python3 dv/tb/pmt_tb_cases.py
TB_DIR    = $(BUILD)/test/$(1)

TOP_TESTS += top_pulses top_loss top_reset_mac top_reset_core

# Dispersed pulses across the trial range, widths 1 to 64
top_pulses_TOP   := $(TB_TOP)
top_pulses_FILES := $(TB_FILES)
top_pulses_RTL   := $(TB_RTL)
top_pulses_SIZE  := reduced
top_pulses_PRE   := $(TB_CASES) dv/tb/cases/top_pulses.json $(call TB_DIR,top_pulses)
top_pulses_ARGS  := +test=stream +case=$(call TB_DIR,top_pulses) +truncated_count=0 +seed=1 +lpddr5_seed=1 \
                    +lpddr5_stall=20

# Packet loss, bursts, reordering and duplicates with heavy host backpressure
top_loss_TOP   := $(TB_TOP)
top_loss_FILES := $(TB_FILES)
top_loss_RTL   := $(TB_RTL)
top_loss_SIZE  := reduced
top_loss_PRE   := $(TB_CASES) dv/tb/cases/top_loss.json $(call TB_DIR,top_loss)
top_loss_ARGS  := +test=stream +case=$(call TB_DIR,top_loss) +truncated_count=0 +seed=2 +heavy=1 +lpddr5_seed=2 \
                  +lpddr5_stall=30

# MAC reset in frame 601 (beam 1, spectrum 150), beat 12
TOP_RESET_MAC_FRAME := 601
top_reset_mac_TOP   := $(TB_TOP)
top_reset_mac_FILES := $(TB_FILES)
top_reset_mac_RTL   := $(TB_RTL)
top_reset_mac_SIZE  := reduced
top_reset_mac_PRE   := $(TB_CASES) dv/tb/cases/top_reset_mac.json $(call TB_DIR,top_reset_mac) \
                       --cut-frame $(TOP_RESET_MAC_FRAME)
top_reset_mac_ARGS  := +test=reset_mac +case=$(call TB_DIR,top_reset_mac) +cut_frame=$(TOP_RESET_MAC_FRAME) \
                       +cut_beat=12 +truncated_count=1 +truncated_info=1 +seed=3 +lpddr5_seed=3 +lpddr5_stall=20

# Core reset in frame 562 of case a (beam 2, spectrum 140), then case b on the fresh core
top_reset_core_TOP   := $(TB_TOP)
top_reset_core_FILES := $(TB_FILES)
top_reset_core_RTL   := $(TB_RTL)
top_reset_core_SIZE  := reduced
top_reset_core_PRE   := $(TB_CASES) dv/tb/cases/top_reset_core_a.json $(call TB_DIR,top_reset_core)/a \
                        && $(TB_CASES) dv/tb/cases/top_reset_core_b.json $(call TB_DIR,top_reset_core)/b
top_reset_core_ARGS  := +test=reset_core +case=$(call TB_DIR,top_reset_core)/a \
                        +case_b=$(call TB_DIR,top_reset_core)/b +cut_frame=562 +cut_beat=20 +truncated_info=0 +seed=4 \
                        +lpddr5_seed=4 +lpddr5_stall=20
