-f dv/unit/front/front_rtl.f
-f dv/unit/common/common.f
rtl/if/ksc_apb_if.sv
dv/unit/common/ksc_unit_bus_pkg.sv
dv/unit/front/ksc_front_ref_pkg.sv
dv/unit/front/tb_ksc_front.sv
