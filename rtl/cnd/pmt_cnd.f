rtl/cnd/pmt_cnd_table.sv
rtl/cnd/pmt_cnd_order.sv
rtl/cnd/pmt_cnd.sv
