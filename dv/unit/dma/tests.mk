# =============================================================================
# tests.mk : unit tests of the host ring writer
# =============================================================================

UNIT_TESTS += dma_ring

dma_ring_TOP   := tb_dma
dma_ring_FILES := dv/unit/dma/tb_dma.sv
dma_ring_RTL   := rtl/pmt_common.f rtl/pmt_common_checkers.f rtl/csr/pmt_csr.f \
                  rtl/dma/pmt_dma.f rtl/dma/pmt_dma_checkers.f
