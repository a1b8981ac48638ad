rtl/ing/pmt_ing_header.sv
rtl/ing/pmt_ing_parser.sv
rtl/ing/pmt_ing_report.sv
rtl/ing/pmt_ing.sv
