-f rtl/ksc_no_pbch.f
-f dv/tb/tb_files.f
