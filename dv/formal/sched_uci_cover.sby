# ----------------------------------------------------------------------------
# sched_uci_cover.sby : two-segment UCI on one core, 4-entry table
# ----------------------------------------------------------------------------

# One core and one ring, so that both segments queue on the same core. Only the UCI covers are
# kept.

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
read_slang -D FORMAL --unroll-limit 100000 -f dv/formal/ksc_sched_formal.f --top ksc_sched_formal -G RESET_CYCLES=1 -G NUM_CORES=1 -G RINGS_ON=1
opt_clean
prep -top ksc_sched_formal
chformal -assert -remove
chformal -cover -remove c:* c:*c_uci_* %d

[files]
rtl rtl
dv/formal dv/formal
