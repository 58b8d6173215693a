# ----------------------------------------------------------------------------
# M29.eqy : mutant M29 against the timer it was drawn from
# ----------------------------------------------------------------------------
# The mutant's loop also writes expire_evt[x][NUM_CARRIERS], an index past the
# end of the vector, which elaboration drops. The mutated copy is made under
# build/equiv and the product source is read unchanged as the gold design.

[gold]
read_slang rtl/pkg/ksc_pkg.sv rtl/sched/ksc_sched_pkg.sv rtl/if/ksc_ctx_if.sv rtl/sched/ksc_sched_cancel_if.sv rtl/sched/ksc_sched_stat_if.sv rtl/sched/ksc_sched_timer.sv dv/mutants/equiv/ksc_sched_timer_equiv.sv --top ksc_sched_timer_equiv
prep -top ksc_sched_timer_equiv

[gate]
exec -- mkdir -p build/equiv/M29
exec -- sed "68s/for (int c = 0; c < NUM_CARRIERS; c++) begin/for (int c = 0; c <= NUM_CARRIERS; c++) begin/" rtl/sched/ksc_sched_timer.sv > build/equiv/M29/ksc_sched_timer.sv
exec -expect-return 0 -- grep -q "c <= NUM_CARRIERS" build/equiv/M29/ksc_sched_timer.sv
read_slang rtl/pkg/ksc_pkg.sv rtl/sched/ksc_sched_pkg.sv rtl/if/ksc_ctx_if.sv rtl/sched/ksc_sched_cancel_if.sv rtl/sched/ksc_sched_stat_if.sv build/equiv/M29/ksc_sched_timer.sv dv/mutants/equiv/ksc_sched_timer_equiv.sv --top ksc_sched_timer_equiv
prep -top ksc_sched_timer_equiv

[strategy sat]
use sat
depth 10
