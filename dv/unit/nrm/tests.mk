# =============================================================================
# tests.mk : normalization unit tests
# =============================================================================

NRM_RTL := rtl/pmt_common.f rtl/pmt_common_checkers.f rtl/nrm/pmt_nrm.f rtl/checkers/pmt_nrm_checkers.f

UNIT_TESTS += nrm_spectra nrm_no_zero_dm nrm_full_channels

nrm_spectra_TOP   := tb_nrm
nrm_spectra_FILES := dv/unit/nrm/tb_nrm.sv
nrm_spectra_SIZE  := reduced
nrm_spectra_RTL   := $(NRM_RTL)
nrm_spectra_PRE   := python3 dv/unit/nrm/make_cases.py $(BUILD)/test/nrm_spectra --seed 1
nrm_spectra_ARGS  := +cases=$(BUILD)/test/nrm_spectra +latency=3 +ready=70

nrm_no_zero_dm_TOP   := tb_nrm_no_zero_dm
nrm_no_zero_dm_FILES := dv/unit/nrm/tb_nrm.sv dv/unit/nrm/tb_nrm_no_zero_dm.sv
nrm_no_zero_dm_SIZE  := reduced
nrm_no_zero_dm_RTL   := $(NRM_RTL)
nrm_no_zero_dm_PRE   := python3 dv/unit/nrm/make_cases.py $(BUILD)/test/nrm_no_zero_dm --seed 2 --no-zero-dm
nrm_no_zero_dm_ARGS  := +cases=$(BUILD)/test/nrm_no_zero_dm +latency=1 +ready=100

nrm_full_channels_TOP   := tb_nrm
nrm_full_channels_FILES := dv/unit/nrm/tb_nrm.sv
nrm_full_channels_SIZE  := throughput
nrm_full_channels_RTL   := $(NRM_RTL)
nrm_full_channels_PRE   := python3 dv/unit/nrm/make_cases.py $(BUILD)/test/nrm_full_channels --channels 1024 --seed 3
nrm_full_channels_ARGS  := +cases=$(BUILD)/test/nrm_full_channels +latency=6 +ready=40
