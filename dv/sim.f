-F rtl/hsd.f
