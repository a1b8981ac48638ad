rtl/checkers/pmt_rob_checker.sv
rtl/checkers/pmt_rob_owner_checker.sv
rtl/checkers/pmt_rob_bind.sv
