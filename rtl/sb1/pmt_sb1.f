rtl/sb1/pmt_sb_pkg.sv
rtl/sb1/pmt_sb_events.sv
rtl/sb1/pmt_sb1_table.sv
rtl/sb1/pmt_sb1_fetch.sv
rtl/sb1/pmt_sb1_engine.sv
rtl/sb1/pmt_sb1_work.sv
rtl/sb1/pmt_sb1_tile.sv
rtl/sb1/pmt_sb1_lanes.sv
rtl/sb1/pmt_sb1_writer.sv
rtl/sb1/pmt_sb1.sv
