[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D PMT_SIZE_REDUCED pmt_pkg.sv pmt_rob_owner.sv rob_owner_formal.sv --top rob_owner_formal
prep -top rob_owner_formal
memory_map
opt -fast

[files]
../../rtl/pkg/pmt_pkg.sv
../../rtl/rob/pmt_rob_owner.sv
rob_owner_formal.sv
