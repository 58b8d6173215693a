-f dv/unit/common/common.f
-f dv/model/model.f
rtl/core/ksc_core_pkg.sv
rtl/core/ksc_core_select.sv
dv/unit/select/tb_ksc_core_select.sv
