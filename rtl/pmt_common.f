rtl/pkg/pmt_pkg.sv
rtl/common/pmt_secded_pkg.sv
rtl/common/pmt_secded_enc.sv
rtl/common/pmt_secded_dec.sv
rtl/common/pmt_ram_1r1w.sv
rtl/common/pmt_ram_sp.sv
rtl/common/pmt_ecc_ram.sv
rtl/common/pmt_ecc_ram_mirror.sv
rtl/common/pmt_ecc_ram_granule.sv
rtl/common/pmt_scrub_report.sv
rtl/common/pmt_sync_bit.sv
rtl/common/pmt_async_fifo.sv
rtl/common/pmt_sync_fifo.sv
rtl/common/pmt_pick.sv
rtl/common/pmt_port_stage.sv
rtl/common/pmt_input_stage.sv
rtl/common/pmt_ecc_fifo.sv
rtl/common/pmt_rr_arb.sv
rtl/common/pmt_inv_sqrt_table.sv
rtl/common/pmt_inv_sqrt.sv
rtl/if/pmt_pkt_if.sv
rtl/if/pmt_slot_if.sv
rtl/if/pmt_spectrum_if.sv
rtl/if/pmt_token_if.sv
rtl/if/pmt_tile_read_if.sv
rtl/if/pmt_series_write_if.sv
rtl/if/pmt_window_read_if.sv
rtl/if/pmt_fine_if.sv
rtl/if/pmt_box_if.sv
rtl/if/pmt_record_if.sv
rtl/if/pmt_offer_if.sv
rtl/if/pmt_count_if.sv
rtl/if/pmt_log_if.sv
rtl/if/pmt_scrub_if.sv
rtl/if/pmt_table_if.sv
