[options]
mode prove

[engines]
abc pdr

[script]
read_slang pmt_pkg.sv pmt_mem_pkg.sv pmt_sync_fifo.sv pmt_mem_id_timer.sv pmt_mem_read_port.sv mem_read_port_formal.sv --top mem_read_port_formal
prep -top mem_read_port_formal
memory_map
opt -fast

[files]
../../rtl/pkg/pmt_pkg.sv
../../rtl/mem/pmt_mem_pkg.sv
../../rtl/common/pmt_sync_fifo.sv
../../rtl/mem/pmt_mem_id_timer.sv
../../rtl/mem/pmt_mem_read_port.sv
mem_read_port_formal.sv
