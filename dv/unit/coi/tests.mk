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

# Trigger rule across clustering and coincidence: chains of continuations after
# a vetoed head, a held-off head, and a head below trigger_threshold
UNIT_TESTS += coi_chain

coi_chain_TOP   := tb_coi_chain
coi_chain_FILES := dv/unit/coi/tb_coi_chain.sv
coi_chain_RTL   := rtl/pmt_common.f rtl/pmt_common_checkers.f rtl/csr/pmt_csr.f rtl/cnd/pmt_cnd.f \
                   rtl/cnd/pmt_cnd_checkers.f rtl/coi/pmt_coi.f rtl/coi/pmt_coi_checkers.f
coi_chain_PRE   := python3 dv/unit/coi/chain_vectors.py $(BUILD)/test/coi_chain
coi_chain_ARGS  := +dir=build/test/coi_chain

# Double-bit errors in the map, the record queue and the chain table on the
# same two units
UNIT_TESTS += coi_chain_errors

coi_chain_errors_TOP   := tb_coi_chain
coi_chain_errors_FILES := $(coi_chain_FILES)
coi_chain_errors_RTL   := $(coi_chain_RTL)
coi_chain_errors_PRE   := python3 dv/unit/coi/chain_vectors.py $(BUILD)/test/coi_chain_errors --errors
coi_chain_errors_ARGS  := +dir=build/test/coi_chain_errors

# Blocks that release more records than the host ring FIFO holds, a stalled
# host, queues short of room and a full ring, with pmt_dma behind the unit
UNIT_TESTS += coi_dma

coi_dma_TOP   := tb_coi_dma
coi_dma_FILES := dv/unit/coi/tb_coi_dma.sv
coi_dma_RTL   := rtl/pmt_common.f rtl/pmt_common_checkers.f rtl/csr/pmt_csr.f \
                 rtl/coi/pmt_coi.f rtl/coi/pmt_coi_checkers.f rtl/dma/pmt_dma.f \
                 rtl/dma/pmt_dma_checkers.f

# Beam-block ends of clustering at their shortest spacing into a full
# beam-block queue, with every decision forced and the host stalled
UNIT_TESTS += coi_chain_spacing

coi_chain_spacing_TOP   := tb_coi_chain
coi_chain_spacing_FILES := $(coi_chain_FILES)
coi_chain_spacing_RTL   := $(coi_chain_RTL)
coi_chain_spacing_ARGS  := +spacing
