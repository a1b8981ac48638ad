rtl/checkers/pmt_dma_checker.sv
rtl/checkers/pmt_dma_bind.sv
