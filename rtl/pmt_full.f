-f rtl/pmt_design.f
