rtl/checkers/pmt_sb2_checker.sv
rtl/checkers/pmt_sb2_bind.sv
