# ----------------------------------------------------------------------------
# sched_full.sby : scheduler properties, 64-entry table, one core
# ----------------------------------------------------------------------------

# One core only. No group is dispatched within the depth, so the second core would add logic
# that never leaves reset.

[options]
mode bmc
depth 10
multiclock off
timeout 900

[engines]
smtbmc --keep-going bitwuzla

[script]
read_slang -D FORMAL --unroll-limit 100000 -f dv/formal/ksc_sched_formal.f --top ksc_sched_formal -G RESET_CYCLES=2 -G NUM_CORES=1
opt_clean
prep -top ksc_sched_formal
chformal -remove t:$check c:*a_inv_* %i

[files]
rtl rtl
dv/formal dv/formal
