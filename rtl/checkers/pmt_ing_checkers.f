rtl/checkers/pmt_ing_checker.sv
rtl/checkers/pmt_ing_parser_checker.sv
rtl/checkers/pmt_ing_bind.sv
