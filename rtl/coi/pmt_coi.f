rtl/coi/pmt_coi_map.sv
rtl/coi/pmt_coi_trigger.sv
rtl/coi/pmt_coi.sv
