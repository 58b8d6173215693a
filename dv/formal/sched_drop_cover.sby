# ----------------------------------------------------------------------------
# sched_drop_cover.sby : drop behind a running decode, 4-entry table
# ----------------------------------------------------------------------------

# One core, so that the second group queues behind the first group's running decode instead of
# going to an idle core. The steady environment of the harness holds the handshakes ready and
# the bus free of errors. Only c_drop_retired is kept.

[options]
mode cover
depth 30
multiclock off
timeout 900
vcd off

[engines]
smtbmc yices

[script]
exec -- sed -i -e "s/TABLE_DEPTH = 64;/TABLE_DEPTH = 4;/" -e "s/GROUP_W = 6;/GROUP_W = 2;/" rtl/pkg/ksc_pkg.sv
exec -expect-return 0 -- grep -q "TABLE_DEPTH = 4;" rtl/pkg/ksc_pkg.sv
exec -expect-return 0 -- grep -q "GROUP_W = 2;" rtl/pkg/ksc_pkg.sv
read_slang -D FORMAL --unroll-limit 100000 -f dv/formal/ksc_sched_formal.f --top ksc_sched_formal -G RESET_CYCLES=1 -G NUM_CORES=1 -G STEADY=1
opt_clean
prep -top ksc_sched_formal
chformal -assert -remove
chformal -cover -remove c:* c:*c_drop_retired* %d

[files]
rtl rtl
dv/formal dv/formal
