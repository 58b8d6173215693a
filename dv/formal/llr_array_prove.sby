# ----------------------------------------------------------------------------
# llr_array_prove.sby : LLR array pointer ownership, unbounded
# ----------------------------------------------------------------------------

# Unused cells go before prep, whose passes spend minutes and 5 GB on the unreduced array.

[options]
mode prove
multiclock off
timeout 900

[engines]
abc pdr

[script]
read_slang -D FORMAL --unroll-limit 100000 -f dv/formal/ksc_llr_array_formal.f --top ksc_llr_array_formal --blackboxed-module ksc_core_node_stat
opt_clean
prep -top ksc_llr_array_formal

[files]
rtl rtl
dv/formal dv/formal
