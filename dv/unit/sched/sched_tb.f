-f rtl/sched/sched.f
-f dv/unit/common/common.f
rtl/chk/ksc_sched_chk.sv
rtl/chk/ksc_sched_bind.sv
rtl/chk/ksc_pbch_mib_chk.sv
rtl/chk/ksc_pbch_bind.sv
dv/unit/sched/tb_sched_pkg.sv
+incdir+dv/unit/sched
dv/unit/sched/tb_ksc_sched.sv
