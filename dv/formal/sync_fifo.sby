[tasks]
depth2
depth3

[options]
mode prove

[engines]
abc pdr

[script]
depth2: read_slang pmt_sync_fifo.sv sync_fifo_formal.sv --top sync_fifo_formal -G DEPTH=2
depth3: read_slang pmt_sync_fifo.sv sync_fifo_formal.sv --top sync_fifo_formal -G DEPTH=3
prep -top sync_fifo_formal
memory_map
opt -fast

[files]
../../rtl/common/pmt_sync_fifo.sv
sync_fifo_formal.sv
