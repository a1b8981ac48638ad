[options]
mode prove

[engines]
abc pdr

[script]
read_slang pmt_pkg.sv pmt_csr_map_pkg.sv pmt_record_if.sv pmt_count_if.sv pmt_log_if.sv pmt_sync_fifo.sv pmt_rr_arb.sv pmt_dma.sv dma_formal.sv --top dma_formal
prep -top dma_formal
memory_map
opt -fast

[files]
../../rtl/pkg/pmt_pkg.sv
../../rtl/csr/pmt_csr_map_pkg.sv
../../rtl/if/pmt_record_if.sv
../../rtl/if/pmt_count_if.sv
../../rtl/if/pmt_log_if.sv
../../rtl/common/pmt_sync_fifo.sv
../../rtl/common/pmt_rr_arb.sv
../../rtl/dma/pmt_dma.sv
dma_formal.sv
