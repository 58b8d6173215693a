-Idv/model
-Idv/tb
dv/model/ksc_model_pkg.sv
dv/tb/ksc_tb_if.sv
dv/tb/ksc_tb_pkg.sv
dv/tb/ksc_tb_bus_chk.sv
-f rtl/chk/chk.f
dv/tb/ksc_tb_top.sv
