# =============================================================================
# tests.mk : throughput of the two dedispersion stages at full load
# =============================================================================

PERF_RTL   := rtl/pmt_common.f rtl/pmt_common_checkers.f rtl/mem/pmt_mem.f rtl/sb1/pmt_sb1.f \
              rtl/sb2/pmt_sb2.f rtl/checkers/pmt_mem_checkers.f rtl/checkers/pmt_sb1_checkers.f \
              rtl/checkers/pmt_sb2_checkers.f
PERF_TABLES = python3 dv/gen/pmt_tables.py --size full --f-low 885 --f-high 1500 --out $(BUILD)/test/$(1)

PERF_FILES := dv/common/pmt_lpddr5_model.sv dv/unit/perf/tb_throughput.sv

UNIT_TESTS += perf_throughput

# One round of the four beams at the widest band, measured per beam-block
perf_throughput_TOP   := tb_throughput
perf_throughput_SIZE  := throughput
perf_throughput_RTL   := $(PERF_RTL)
perf_throughput_FILES := $(PERF_FILES)
perf_throughput_PRE   := $(call PERF_TABLES,perf_throughput)
perf_throughput_ARGS  := +tables=$(BUILD)/test/perf_throughput +stage2_blocks=4 +lpddr5_seed=11 \
                         +lpddr5_stall=20

# Four rounds at the full-load pace over elapsed time, run outside CI
perf_throughput_long_TOP   := tb_throughput
perf_throughput_long_SIZE  := throughput
perf_throughput_long_RTL   := $(PERF_RTL)
perf_throughput_long_FILES := $(PERF_FILES)
perf_throughput_long_PRE   := $(call PERF_TABLES,perf_throughput_long)
perf_throughput_long_ARGS  := +tables=$(BUILD)/test/perf_throughput_long +settle_blocks=1 \
                              +measure_blocks=4 +lpddr5_seed=12 +lpddr5_stall=20
