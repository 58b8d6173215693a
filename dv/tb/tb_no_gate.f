-f rtl/ksc_no_gate.f
-f dv/tb/tb_files.f
