-f rtl/ksc_rtl.f
-GNUM_CORES=1
