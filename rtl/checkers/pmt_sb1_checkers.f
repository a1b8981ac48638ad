rtl/checkers/pmt_sb1_checker.sv
rtl/checkers/pmt_sb_events_checker.sv
rtl/checkers/pmt_sb1_bind.sv
