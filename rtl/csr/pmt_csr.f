rtl/csr/pmt_csr_map_pkg.sv
rtl/csr/pmt_csr_counter_bank.sv
rtl/csr/pmt_csr_counters.sv
rtl/csr/pmt_csr_log_fifo.sv
rtl/csr/pmt_csr_log.sv
rtl/csr/pmt_csr_axil.sv
rtl/csr/pmt_csr_banks.sv
rtl/csr/pmt_csr_regs.sv
rtl/csr/pmt_csr_commit.sv
rtl/csr/pmt_csr_events.sv
rtl/csr/pmt_csr.sv
