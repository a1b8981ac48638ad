rtl/checkers/pmt_mem_checker.sv
rtl/checkers/pmt_mem_push_checker.sv
rtl/checkers/pmt_mem_bind.sv
