rtl/cnd/pmt_cnd_table.sv
rtl/cnd/pmt_cnd_order.sv
rtl/cnd/pmt_cnd_release.sv
rtl/cnd/pmt_cnd_save.sv
rtl/cnd/pmt_cnd.sv
