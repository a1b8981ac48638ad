+define+PMT_SIZE_THROUGHPUT
-f rtl/pmt_design.f
