rtl/dma/pmt_dma.sv
