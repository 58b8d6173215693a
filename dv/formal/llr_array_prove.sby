# ----------------------------------------------------------------------------
# llr_array_prove.sby : LLR array pointer ownership, unbounded
# ----------------------------------------------------------------------------

[options]
mode prove
multiclock off
timeout 900

[engines]
abc pdr

[script]
read_slang -D FORMAL -f dv/formal/ksc_llr_array_formal.f --top ksc_llr_array_formal --blackboxed-module ksc_core_node_stat
prep -top ksc_llr_array_formal

[files]
rtl rtl
dv/formal dv/formal
