-f rtl/ksc_rtl.f
-GGATE_EN=0
