# ----------------------------------------------------------------------------
# M18.eqy : equivalence of mutant M18 with the staging flops it mutates
# ----------------------------------------------------------------------------
# Run from the repository root: eqy -f dv/mutants/equiv/M18.eqy (work folder M18).
# M18 is a deliberate test bug. Its extra loop pass, q = STAGE_QUADS, writes past the end of
# the quad array, and that write is dropped, so no test can tell it from the original.

[gold]
read_slang --top ksc_rate_recovery_stage rtl/pkg/ksc_pkg.sv rtl/pkg/ksc_tables_pkg.sv rtl/front/ksc_rate_recovery_pkg.sv rtl/front/ksc_rate_recovery_stage.sv
prep -top ksc_rate_recovery_stage
memory -nomap

[gate]
exec -expect-return 0 -- python3 dv/mutants/equiv/M18_apply.py M18/ksc_rate_recovery_stage_m18.sv
read_slang --top ksc_rate_recovery_stage rtl/pkg/ksc_pkg.sv rtl/pkg/ksc_tables_pkg.sv rtl/front/ksc_rate_recovery_pkg.sv M18/ksc_rate_recovery_stage_m18.sv
prep -top ksc_rate_recovery_stage
memory -nomap

[strategy sat]
use sat
depth 1
