rtl/checkers/pmt_box_checker.sv
rtl/checkers/pmt_box_history_checker.sv
rtl/checkers/pmt_box_report_checker.sv
rtl/checkers/pmt_box_stats_checker.sv
rtl/checkers/pmt_box_output_checker.sv
rtl/checkers/pmt_box_window_checker.sv
rtl/checkers/pmt_box_bind.sv
