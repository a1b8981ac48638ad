rtl/checkers/pmt_nrm_checker.sv
rtl/checkers/pmt_nrm_stats_checker.sv
rtl/checkers/pmt_nrm_bind.sv
