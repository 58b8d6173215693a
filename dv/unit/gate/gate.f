-f dv/unit/common/common.f
rtl/pkg/ksc_pkg.sv
rtl/core/ksc_gate.sv
rtl/chk/ksc_gate_chk.sv
dv/unit/gate/ksc_gate_bind.sv
dv/unit/gate/tb_ksc_gate.sv
