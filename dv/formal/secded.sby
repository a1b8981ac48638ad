[tasks]
data13
data32
data64
data256

[options]
mode prove

[engines]
abc pdr

[script]
data13:  read_slang pmt_secded_pkg.sv pmt_secded_enc.sv pmt_secded_dec.sv secded_formal.sv --top secded_formal -G DATA_W=13
data32:  read_slang pmt_secded_pkg.sv pmt_secded_enc.sv pmt_secded_dec.sv secded_formal.sv --top secded_formal -G DATA_W=32
data64:  read_slang pmt_secded_pkg.sv pmt_secded_enc.sv pmt_secded_dec.sv secded_formal.sv --top secded_formal -G DATA_W=64
data256: read_slang pmt_secded_pkg.sv pmt_secded_enc.sv pmt_secded_dec.sv secded_formal.sv --top secded_formal -G DATA_W=256
prep -top secded_formal

[files]
../../rtl/common/pmt_secded_pkg.sv
../../rtl/common/pmt_secded_enc.sv
../../rtl/common/pmt_secded_dec.sv
secded_formal.sv
