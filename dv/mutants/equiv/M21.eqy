# ----------------------------------------------------------------------------
# M21.eqy : PBCH position loop run one past the payload
# ----------------------------------------------------------------------------
# M21 is a deliberate test bug. Its extra generate pass writes scramble[PBCH_A], which does not
# exist, and adds nothing that reaches an output. The gate is the row's tree in mutant/, which
# dv/mutants/run.sh places beside the unchanged sources.

[gold]
read_slang rtl/pkg/ksc_pkg.sv rtl/pbch/ksc_pbch_pkg.sv rtl/pbch/ksc_pbch_tables_pkg.sv rtl/pbch/ksc_pbch_mib.sv --top ksc_pbch_mib
prep -top ksc_pbch_mib

[gate]
read_slang rtl/pkg/ksc_pkg.sv rtl/pbch/ksc_pbch_pkg.sv rtl/pbch/ksc_pbch_tables_pkg.sv mutant/rtl/pbch/ksc_pbch_mib.sv --top ksc_pbch_mib -Wno-index-oob
prep -top ksc_pbch_mib

[strategy sat]
use sat
depth 2
