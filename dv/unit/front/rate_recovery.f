-f dv/unit/front/front_rtl.f
-f dv/unit/common/common.f
dv/unit/front/ksc_front_ref_pkg.sv
dv/unit/front/tb_ksc_rate_recovery.sv
