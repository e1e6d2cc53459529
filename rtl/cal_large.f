-f rtl/cal_rtl.f
