rtl/sb2/pmt_sb2_table.sv
rtl/sb2/pmt_sb2_issue.sv
rtl/sb2/pmt_sb2_accumulators.sv
rtl/sb2/pmt_sb2_sum.sv
rtl/sb2/pmt_sb2.sv
