# ----------------------------------------------------------------------------
# M29.eqy : mutant M29 against the timer it was drawn from
# ----------------------------------------------------------------------------
# The mutant's loop also writes expire_evt[x][NUM_CARRIERS], an index past the
# end of the vector, which elaboration drops. The timer is read alone, its
# interface ports taken as top-level ports with every input free. The gate is
# the row's tree in mutant/, and the product source is the gold design.

[gold]
read_slang rtl/pkg/ksc_pkg.sv rtl/sched/ksc_sched_pkg.sv rtl/if/ksc_ctx_if.sv rtl/sched/ksc_sched_cancel_if.sv rtl/sched/ksc_sched_stat_if.sv rtl/sched/ksc_sched_timer.sv --allow-toplevel-iface-ports --top ksc_sched_timer
prep -top ksc_sched_timer

[gate]
read_slang rtl/pkg/ksc_pkg.sv rtl/sched/ksc_sched_pkg.sv rtl/if/ksc_ctx_if.sv rtl/sched/ksc_sched_cancel_if.sv rtl/sched/ksc_sched_stat_if.sv mutant/rtl/sched/ksc_sched_timer.sv --allow-toplevel-iface-ports --top ksc_sched_timer
prep -top ksc_sched_timer

[strategy sat]
use sat
depth 10
