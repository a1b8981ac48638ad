-f rtl/pmt_common_checkers.f
