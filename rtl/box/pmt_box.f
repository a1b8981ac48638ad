rtl/box/pmt_box_history.sv
rtl/box/pmt_box_window.sv
rtl/box/pmt_box_snr.sv
rtl/box/pmt_box_select.sv
rtl/box/pmt_box_report.sv
rtl/box/pmt_box_stats.sv
rtl/box/pmt_box_output.sv
rtl/box/pmt_box.sv
