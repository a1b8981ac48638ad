[tasks]
lead1
lead2

[options]
lead1: mode bmc
lead1: depth 40
lead2: mode prove
multiclock on

[engines]
lead1: smtbmc yices
lead2: abc pdr

[script]
lead1: read_slang pmt_reset_sync.sv pmt_sync_bit.sv pmt_async_fifo.sv async_fifo_formal.sv --top async_fifo_formal -G MAX_LEAD=1
lead2: read_slang pmt_reset_sync.sv pmt_sync_bit.sv pmt_async_fifo.sv async_fifo_formal.sv --top async_fifo_formal -G MAX_LEAD=2
prep -top async_fifo_formal
memory_map
opt -fast

[files]
../../rtl/common/pmt_reset_sync.sv
../../rtl/common/pmt_sync_bit.sv
../../rtl/common/pmt_async_fifo.sv
async_fifo_formal.sv
