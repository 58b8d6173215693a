# ----------------------------------------------------------------------------
# llr_array_cover.sby : LLR array reachability of lazy copies
# ----------------------------------------------------------------------------

# Unused cells go before prep, whose passes spend minutes and 5 GB on the unreduced array.

[options]
mode cover
depth 24
multiclock off
timeout 900
vcd off

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL --unroll-limit 100000 -f dv/formal/ksc_llr_array_formal.f --top ksc_llr_array_formal --blackboxed-module ksc_core_node_stat
opt_clean
prep -top ksc_llr_array_formal
chformal -assert -remove

[files]
rtl rtl
dv/formal dv/formal
