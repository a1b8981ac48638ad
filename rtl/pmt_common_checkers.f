rtl/checkers/pmt_async_fifo_checker.sv
rtl/checkers/pmt_sync_fifo_checker.sv
rtl/checkers/pmt_ecc_ram_checker.sv
rtl/checkers/pmt_secded_checker.sv
rtl/checkers/pmt_ecc_ram_mirror_checker.sv
rtl/checkers/pmt_rr_arb_checker.sv
rtl/checkers/pmt_common_bind.sv
