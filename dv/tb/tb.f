-f rtl/ksc_default.f
-f dv/tb/tb_files.f
