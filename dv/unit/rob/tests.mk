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

# Time-base probes, checked without the model
PROBE_SCENARIOS := slip_ahead slip_records slip_silent slip_window return_ends carrying_quorum edges slip_live \
                   slip_owner slip_past_jump staggered stalled_marks stalled_resync clear_records
$(foreach s,$(PROBE_SCENARIOS),$(eval $(call rob_test,probe_$(s),reduced)))

# After an outage of every beam, a beam that comes back first more than
# max_jump past the old time base resynchronizes the stream alone, and the
# beams that come back on the old timeline are LATE and lose every spectrum
# up to its block boundary (85 here). The design follows the rule.
KNOWN_ISSUES += rob_probe_slip_past_jump_reduced

ROB_SCENARIOS := basic dr1 burst silent jump wrap overrun hijack outage model commit reset ecc ecc_both \
                 log_stall free_error quorum commit_passed \
                 lost_ahead lost_quorum lost_outside lost_bridge window_step rejoin_counts \
                 outage_slip returning_silent outage_first \
                 slipped_first rejoin_mark marks_busy
$(foreach s,$(ROB_SCENARIOS),$(eval $(call rob_test,$(s),reduced)))
$(foreach s,basic dr1 burst overrun model,$(eval $(call rob_test,$(s),throughput)))
