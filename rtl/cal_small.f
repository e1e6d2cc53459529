+define+CAL_SMALL_BUILD
-f rtl/cal_rtl.f
