rtl/pkg/ksc_pkg.sv
rtl/pkg/ksc_tables_pkg.sv
dv/gls/ksc_gls_shell.sv
-Idv/model
-Idv/tb
dv/model/ksc_model_pkg.sv
dv/tb/ksc_tb_if.sv
dv/tb/ksc_tb_pkg.sv
dv/tb/ksc_tb_bus_chk.sv
dv/tb/ksc_tb_top.sv
