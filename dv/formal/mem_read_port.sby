[options]
mode prove

[engines]
abc pdr

[script]
read_slang pmt_pkg.sv pmt_mem_pkg.sv pmt_secded_pkg.sv pmt_secded_enc.sv pmt_secded_dec.sv pmt_ram_1r1w.sv pmt_ecc_ram.sv pmt_ecc_fifo.sv pmt_sync_fifo.sv pmt_mem_id_timer.sv pmt_mem_read_port.sv mem_read_port_formal.sv --top mem_read_port_formal
prep -top mem_read_port_formal
memory_map
opt -fast

[files]
../../rtl/pkg/pmt_pkg.sv
../../rtl/mem/pmt_mem_pkg.sv
../../rtl/common/pmt_secded_pkg.sv
../../rtl/common/pmt_secded_enc.sv
../../rtl/common/pmt_secded_dec.sv
../../rtl/common/pmt_ram_1r1w.sv
../../rtl/common/pmt_ecc_ram.sv
../../rtl/common/pmt_ecc_fifo.sv
../../rtl/common/pmt_sync_fifo.sv
../../rtl/mem/pmt_mem_id_timer.sv
../../rtl/mem/pmt_mem_read_port.sv
mem_read_port_formal.sv
