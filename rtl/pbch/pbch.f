rtl/pbch/ksc_pbch_pkg.sv
rtl/pbch/ksc_pbch_tables_pkg.sv
rtl/pbch/ksc_pbch_mib.sv
rtl/chk/ksc_pbch_mib_chk.sv
rtl/chk/ksc_pbch_bind.sv
