rtl/checkers/pmt_coi_checker.sv
rtl/checkers/pmt_coi_decide_checker.sv
rtl/checkers/pmt_coi_judge_checker.sv
rtl/checkers/pmt_coi_chain_checker.sv
rtl/checkers/pmt_coi_bind.sv
