# =============================================================================
# tests.mk : RAM wrappers on the platform macro models
# =============================================================================

UNIT_TESTS += syn_ram_macros

syn_ram_macros_TOP   := tb_ram_macros
syn_ram_macros_RTL   := dv/unit/syn/macros_sim.f rtl/pmt_common.f
syn_ram_macros_FILES := dv/unit/syn/tb_ram_macro_lane.sv dv/unit/syn/tb_ram_macros.sv
