# ----------------------------------------------------------------------------
# sched_mid.sby : scheduler properties, 16-entry table, one core
# ----------------------------------------------------------------------------

# At 16 entries the lowest-free search is built in two groups of 8, as at 64 entries, and the
# model is small enough to reach the first inserts. One core only, as sched_small has two.

[options]
mode bmc
depth 14
multiclock off
timeout 900

[engines]
smtbmc --keep-going bitwuzla

[script]
exec -- sed -i -e "s/TABLE_DEPTH = 64;/TABLE_DEPTH = 16;/" -e "s/GROUP_W = 6;/GROUP_W = 4;/" rtl/pkg/ksc_pkg.sv
exec -expect-return 0 -- grep -q "TABLE_DEPTH = 16;" rtl/pkg/ksc_pkg.sv
exec -expect-return 0 -- grep -q "GROUP_W = 4;" rtl/pkg/ksc_pkg.sv
read_slang -D FORMAL --unroll-limit 100000 -f dv/formal/ksc_sched_formal.f --top ksc_sched_formal -G RESET_CYCLES=2 -G NUM_CORES=1
opt_clean
prep -top ksc_sched_formal
chformal -remove t:$check c:*a_inv_* %i

[files]
rtl rtl
dv/formal dv/formal
