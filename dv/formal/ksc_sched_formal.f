-f rtl/sched/sched.f
rtl/chk/ksc_sched_chk.sv
rtl/chk/ksc_sched_bind.sv
dv/formal/ksc_sched_formal.sv
