# =============================================================================
# tests.mk : unit tests of the DRAM ring manager
# =============================================================================

MEM_RTL := rtl/pmt_common.f rtl/pmt_common_checkers.f rtl/mem/pmt_mem.f rtl/checkers/pmt_mem_checkers.f
MEM_FILES := dv/common/pmt_lpddr5_model.sv dv/unit/mem/tb_mem.sv

UNIT_TESTS += mem_basic mem_reset mem_epoch mem_dr3_tile mem_dr3_window mem_dr3_write mem_dr11 mem_errors

mem_basic_TOP       := tb_mem
mem_basic_FILES     := $(MEM_FILES)
mem_basic_RTL       := $(MEM_RTL)
mem_basic_ARGS      := +scenario=basic +lpddr5_seed=1 +lpddr5_stall=20

mem_dr3_tile_TOP    := tb_mem
mem_dr3_tile_FILES  := $(MEM_FILES)
mem_dr3_tile_RTL    := $(MEM_RTL)
mem_dr3_tile_ARGS   := +scenario=dr3_tile +lpddr5_seed=2 +lpddr5_stall=20

mem_dr3_window_TOP   := tb_mem
mem_dr3_window_FILES := $(MEM_FILES)
mem_dr3_window_RTL   := $(MEM_RTL)
mem_dr3_window_ARGS  := +scenario=dr3_window +lpddr5_seed=3 +lpddr5_stall=20

mem_dr11_TOP        := tb_mem
mem_dr11_FILES      := $(MEM_FILES)
mem_dr11_RTL        := $(MEM_RTL)
mem_dr11_ARGS       := +scenario=dr11 +lpddr5_seed=4 +lpddr5_stall=30

mem_errors_TOP      := tb_mem
mem_errors_FILES    := $(MEM_FILES)
mem_errors_RTL      := $(MEM_RTL)
mem_errors_ARGS     := +scenario=errors +lpddr5_seed=5 +lpddr5_stall=20

mem_reset_TOP       := tb_mem
mem_reset_FILES     := $(MEM_FILES)
mem_reset_RTL       := $(MEM_RTL)
mem_reset_ARGS      := +scenario=reset +lpddr5_seed=6 +lpddr5_stall=20

mem_dr3_write_TOP   := tb_mem
mem_dr3_write_FILES := $(MEM_FILES)
mem_dr3_write_RTL   := $(MEM_RTL)
mem_dr3_write_ARGS  := +scenario=dr3_write +lpddr5_seed=7 +lpddr5_stall=20

mem_epoch_TOP       := tb_mem
mem_epoch_FILES     := $(MEM_FILES)
mem_epoch_RTL       := $(MEM_RTL)
mem_epoch_ARGS      := +scenario=epoch +lpddr5_seed=8 +lpddr5_stall=20

# The runs take seconds, and -O0 compiles the testbench in two thirds of the time
$(foreach test,mem_basic mem_reset mem_epoch mem_dr3_tile mem_dr3_window mem_dr3_write mem_dr11 mem_errors,$(eval $(test)_OPT := -O0))

# A spectrum decided before an ID-0 timeout waits out the quarantine
UNIT_TESTS += mem_timeout_decided

mem_timeout_decided_TOP   := tb_mem
mem_timeout_decided_FILES := $(MEM_FILES)
mem_timeout_decided_RTL   := $(MEM_RTL)
mem_timeout_decided_ARGS  := +scenario=timeout_decided +lpddr5_seed=9 +lpddr5_stall=20
mem_timeout_decided_OPT   := -O0
