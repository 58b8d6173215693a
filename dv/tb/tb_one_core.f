-f rtl/ksc_one_core.f
-f dv/tb/tb_files.f
