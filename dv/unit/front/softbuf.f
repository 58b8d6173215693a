-f dv/unit/front/front_rtl.f
dv/unit/front/tb_ksc_softbuf.sv
