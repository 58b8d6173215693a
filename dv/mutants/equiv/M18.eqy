# ----------------------------------------------------------------------------
# M18.eqy : equivalence of mutant M18 with the staging flops it mutates
# ----------------------------------------------------------------------------
# M18 is a deliberate test bug. Its extra loop pass, q = STAGE_QUADS, writes past the end of
# the quad array, and that write is dropped, so no test can tell it from the original. The gate
# is the row's tree in mutant/.

[gold]
read_slang --top ksc_rate_recovery_stage rtl/pkg/ksc_pkg.sv rtl/pkg/ksc_tables_pkg.sv rtl/front/ksc_rate_recovery_pkg.sv rtl/front/ksc_rate_recovery_stage.sv
prep -top ksc_rate_recovery_stage
memory -nomap

[gate]
read_slang --top ksc_rate_recovery_stage rtl/pkg/ksc_pkg.sv rtl/pkg/ksc_tables_pkg.sv rtl/front/ksc_rate_recovery_pkg.sv mutant/rtl/front/ksc_rate_recovery_stage.sv
prep -top ksc_rate_recovery_stage
memory -nomap

[strategy sat]
use sat
depth 1
