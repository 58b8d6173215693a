-f dv/unit/front/front_rtl.f
-f dv/unit/common/common.f
dv/unit/front/tb_ksc_softbuf.sv
