rtl/coi/pmt_coi_pkg.sv
rtl/coi/pmt_coi_map.sv
rtl/coi/pmt_coi_block_queue.sv
rtl/coi/pmt_coi_decide.sv
rtl/coi/pmt_coi_chain.sv
rtl/coi/pmt_coi_judge.sv
rtl/coi/pmt_coi_trigger.sv
rtl/coi/pmt_coi.sv
