rtl/checkers/pmt_mem_checker.sv
rtl/checkers/pmt_mem_bind.sv
