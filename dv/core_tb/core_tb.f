-Idv/model
-Idv/core_tb
-f rtl/core/core.f
-f dv/unit/common/common.f
dv/model/ksc_model_pkg.sv
dv/core_tb/ksc_core_tb_pkg.sv
dv/core_tb/tb_core.sv
