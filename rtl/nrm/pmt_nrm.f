rtl/nrm/pmt_nrm_recip_table.sv
rtl/nrm/pmt_nrm_stats.sv
rtl/nrm/pmt_nrm_emit.sv
rtl/nrm/pmt_nrm_report.sv
rtl/nrm/pmt_nrm_fetch.sv
rtl/nrm/pmt_nrm.sv
