-Idv/model
-Idv/core_tb
-f rtl/core/core.f
-f dv/unit/common/common.f
rtl/chk/ksc_core_chk.sv
rtl/chk/ksc_core_path_chk.sv
rtl/chk/ksc_core_array_chk.sv
rtl/chk/ksc_core_stat_chk.sv
rtl/chk/ksc_core_crc_chk.sv
rtl/chk/ksc_core_bind.sv
rtl/chk/ksc_gate_chk.sv
dv/unit/gate/ksc_gate_bind.sv
dv/model/ksc_model_pkg.sv
dv/core_tb/ksc_core_tb_pkg.sv
dv/core_tb/tb_core.sv
