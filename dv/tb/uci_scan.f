-Idv/model
-Idv/tb
rtl/pkg/ksc_pkg.sv
rtl/pkg/ksc_tables_pkg.sv
dv/model/ksc_model_pkg.sv
dv/tb/ksc_tb_uci_scan.sv
