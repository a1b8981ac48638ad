[options]
mode prove

[engines]
abc pdr

[script]
read_slang pmt_rr_arb.sv rr_arb_formal.sv --top rr_arb_formal -G N=3
prep -top rr_arb_formal

[files]
../../rtl/common/pmt_rr_arb.sv
rr_arb_formal.sv
