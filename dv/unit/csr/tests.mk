# =============================================================================
# tests.mk : unit tests of the register block
# =============================================================================

CSR_RTL := rtl/pmt_common.f rtl/pmt_common_checkers.f rtl/csr/pmt_csr.f rtl/csr/pmt_csr_checkers.f

UNIT_TESTS += csr_regs csr_bank_lock csr_counters csr_log

csr_regs_TOP        := tb_csr
csr_regs_FILES      := dv/unit/csr/tb_csr.sv
csr_regs_RTL        := $(CSR_RTL)
csr_regs_PRE        := python3 dv/unit/csr/check_regs_header.py $$BUILD
csr_regs_ARGS       := +test=regs
csr_bank_lock_TOP   := tb_csr
csr_bank_lock_FILES := dv/unit/csr/tb_csr.sv
csr_bank_lock_RTL   := $(CSR_RTL)
csr_bank_lock_ARGS  := +test=bank_lock
csr_counters_TOP    := tb_csr
csr_counters_FILES  := dv/unit/csr/tb_csr.sv
csr_counters_RTL    := $(CSR_RTL)
csr_counters_ARGS   := +test=counters
csr_log_TOP         := tb_csr
csr_log_FILES       := dv/unit/csr/tb_csr.sv
csr_log_RTL         := $(CSR_RTL)
csr_log_ARGS        := +test=log

# The runs take seconds, and the generated functions are so large that -Os
# triples the compile time
csr_regs_OPT        := -O0
csr_bank_lock_OPT   := -O0
csr_counters_OPT    := -O0
csr_log_OPT         := -O0
