# ----------------------------------------------------------------------------
# llr_array_prove.sby : LLR array pointer ownership, unbounded
# ----------------------------------------------------------------------------

# The package copy is cut to N = 256, which keeps all 16 slots and both passes. Unused cells go
# before prep, whose passes spent minutes and 5 GB on the unreduced full-size array.

[options]
mode prove
multiclock off
timeout 900

[engines]
abc pdr

[script]
exec -- sed -i -e "s/N_MAX = 1024;/N_MAX = 256;/" -e "s/N_LOG_MAX = 10;/N_LOG_MAX = 8;/" rtl/pkg/ksc_pkg.sv
exec -expect-return 0 -- grep -q "N_MAX = 256;" rtl/pkg/ksc_pkg.sv
exec -expect-return 0 -- grep -q "N_LOG_MAX = 8;" rtl/pkg/ksc_pkg.sv
read_slang -D FORMAL --unroll-limit 100000 -f dv/formal/ksc_llr_array_formal.f --top ksc_llr_array_formal --blackboxed-module ksc_core_node_stat
opt_clean
prep -top ksc_llr_array_formal

[files]
rtl rtl
dv/formal dv/formal
