rtl/checkers/pmt_coi_checker.sv
rtl/checkers/pmt_coi_bind.sv
