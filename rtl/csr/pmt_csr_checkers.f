rtl/checkers/pmt_csr_checker.sv
rtl/checkers/pmt_csr_counter_checker.sv
rtl/checkers/pmt_csr_commit_checker.sv
rtl/checkers/pmt_csr_bind.sv
