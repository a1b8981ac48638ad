rtl/checkers/pmt_cnd_checker.sv
rtl/checkers/pmt_cnd_bind.sv
