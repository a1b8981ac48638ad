# =============================================================================
# tests.mk : reorder window unit tests
# =============================================================================

ROB_RTL   := rtl/pmt_common.f rtl/pmt_common_checkers.f rtl/rob/pmt_rob.f rtl/checkers/pmt_rob_checkers.f
ROB_FILES := dv/unit/rob/rob_model.sv dv/unit/rob/tb_rob.sv +incdir+dv/unit/rob

# Scenario, then size
define rob_test
UNIT_TESTS += rob_$(1)_$(2)
rob_$(1)_$(2)_TOP   := tb_rob
rob_$(1)_$(2)_FILES := $(ROB_FILES)
rob_$(1)_$(2)_RTL   := $(ROB_RTL)
rob_$(1)_$(2)_SIZE  := $(2)
rob_$(1)_$(2)_ARGS  := +test=$(1)
endef

ROB_SCENARIOS := basic dr1 burst silent jump wrap overrun hijack outage model commit reset ecc ecc_both \
                 log_stall free_error quorum commit_passed \
                 lost_ahead lost_quorum lost_outside lost_bridge window_step rejoin_counts \
                 outage_slip returning_silent outage_first \
                 slipped_first rejoin_mark marks_busy
$(foreach s,$(ROB_SCENARIOS),$(eval $(call rob_test,$(s),reduced)))
$(foreach s,basic dr1 burst overrun model,$(eval $(call rob_test,$(s),throughput)))
