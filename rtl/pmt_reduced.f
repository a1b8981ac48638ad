+define+PMT_SIZE_REDUCED
-f rtl/pmt_design.f
