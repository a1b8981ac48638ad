[tasks]
bounded
unbounded

[options]
bounded: mode bmc
bounded: depth 20
unbounded: mode prove

[engines]
bounded: abc bmc3
unbounded: abc orpos; pdr

[script]
read_slang pmt_sync_bit_skew.sv pmt_async_fifo.sv async_fifo_formal.sv --top async_fifo_formal -G DEPTH_LOG2=1
prep -top async_fifo_formal
memory_map
opt -fast

# Clocks as enables on the solver clock
dffunmap
techmap -map clock_enable_map.v
select -assert-none t:$*dff* t:$*DFF* t:$*dlatch* t:$*DLATCH*
opt -fast

[files]
pmt_sync_bit_skew.sv
../../rtl/common/pmt_async_fifo.sv
async_fifo_formal.sv
clock_enable_map.v
