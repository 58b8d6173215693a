-f rtl/ksc_default.f
-f dv/unit/common/common.f
-f rtl/chk/chk.f
dv/unit/ring/tb_ring_regs.sv
