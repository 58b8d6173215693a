-f rtl/ksc_rtl.f
