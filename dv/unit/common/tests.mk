# =============================================================================
# tests.mk : unit tests of the shared wrappers
# =============================================================================

UNIT_TESTS += common_secded common_ecc_ram common_async_fifo common_sync_fifo_arb common_inv_sqrt

common_secded_TOP         := tb_secded
common_secded_FILES       := dv/unit/common/tb_secded.sv
common_ecc_ram_TOP        := tb_ecc_ram
common_ecc_ram_FILES      := dv/unit/common/tb_ecc_ram.sv
common_async_fifo_TOP     := tb_async_fifo
common_async_fifo_FILES   := dv/unit/common/tb_async_fifo.sv
common_sync_fifo_arb_TOP  := tb_sync_fifo_arb
common_sync_fifo_arb_FILES := dv/unit/common/tb_sync_fifo_arb.sv
common_inv_sqrt_TOP       := tb_inv_sqrt
common_inv_sqrt_FILES     := dv/unit/common/tb_inv_sqrt.sv

# Two-copy ECC RAM of the delay tables
UNIT_TESTS += common_ecc_ram_mirror

common_ecc_ram_mirror_TOP   := tb_ecc_ram_mirror
common_ecc_ram_mirror_FILES := dv/unit/common/tb_ecc_ram_mirror.sv

# ECC reports of several RAMs in one cycle, passed on one per cycle
UNIT_TESTS += common_scrub_report

common_scrub_report_TOP   := tb_scrub_report
common_scrub_report_FILES := dv/unit/common/tb_scrub_report.sv

# Queue wrapper on a SECDED RAM, compared with a FIFO in flops
UNIT_TESTS += common_ecc_fifo

common_ecc_fifo_TOP   := tb_ecc_fifo
common_ecc_fifo_FILES := dv/unit/common/tb_ecc_fifo.sv

# Port stages, compared with FIFOs in flops
UNIT_TESTS += common_port_stage

common_port_stage_TOP   := tb_port_stage
common_port_stage_FILES := dv/unit/common/tb_port_stage.sv
