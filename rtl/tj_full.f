-f rtl/tj_min.f
