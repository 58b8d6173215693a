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
dv/unit/core/ksc_core_unit_tb.sv
