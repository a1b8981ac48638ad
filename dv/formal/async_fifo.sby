[tasks]
bounded
unbounded

[options]
bounded: mode bmc
bounded: depth 40
unbounded: mode prove
multiclock on

[engines]
bounded: abc bmc3
unbounded: abc scorr; dc2; dretime; dc2; pdr

[script]
read_slang pmt_sync_bit_skew.sv pmt_async_fifo.sv async_fifo_formal.sv --top async_fifo_formal -G DEPTH_LOG2=1
prep -top async_fifo_formal
memory_map
opt -fast

[files]
pmt_sync_bit_skew.sv
../../rtl/common/pmt_async_fifo.sv
async_fifo_formal.sv
