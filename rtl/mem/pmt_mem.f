rtl/mem/pmt_mem_pkg.sv
rtl/mem/pmt_mem_id_timer.sv
rtl/mem/pmt_mem_read_port.sv
rtl/mem/pmt_mem_tile_reader.sv
rtl/mem/pmt_mem_window_reader.sv
rtl/mem/pmt_mem_token_ctrl.sv
rtl/mem/pmt_mem_input_writer.sv
rtl/mem/pmt_mem_series_writer.sv
rtl/mem/pmt_mem_events.sv
rtl/mem/pmt_mem_queue_ecc.sv
rtl/mem/pmt_mem_axi.sv
rtl/mem/pmt_mem.sv
