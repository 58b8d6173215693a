-f rtl/ksc_rtl.f
-GPBCH_EN=0
