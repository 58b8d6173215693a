rtl/pkg/ksc_pkg.sv
-f rtl/pbch/pbch.f
dv/unit/pbch/tb_ksc_pbch_mib.sv
