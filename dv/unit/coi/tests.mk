# =============================================================================
# tests.mk : unit tests of the coincidence unit
# =============================================================================

UNIT_TESTS += coi_decide

coi_decide_TOP   := tb_coi
coi_decide_FILES := dv/unit/coi/tb_coi.sv
coi_decide_RTL   := rtl/pmt_common.f rtl/pmt_common_checkers.f rtl/csr/pmt_csr.f \
                    rtl/coi/pmt_coi.f rtl/coi/pmt_coi_checkers.f

UNIT_TESTS += coi_block_queue

coi_block_queue_TOP   := tb_coi_block_queue
coi_block_queue_SIZE  := full
coi_block_queue_FILES := dv/unit/coi/tb_coi_block_queue.sv
coi_block_queue_RTL   := rtl/pmt_common.f rtl/pmt_common_checkers.f rtl/csr/pmt_csr.f \
                         rtl/coi/pmt_coi.f rtl/coi/pmt_coi_checkers.f
