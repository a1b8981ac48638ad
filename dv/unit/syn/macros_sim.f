+define+PMT_USE_MACROS
-f rtl/common/macros/pmt_macros.f
