# ----------------------------------------------------------------------------
# sched_record_cover.sby : first decoded record, 4-entry table
# ----------------------------------------------------------------------------

# Only c_decoded_record is kept, so that the covers of sched_cover end within their own depth.

[options]
mode cover
depth 27
multiclock off
timeout 900
vcd off

[engines]
smtbmc yices

[script]
exec -- sed -i -e "s/TABLE_DEPTH = 64;/TABLE_DEPTH = 4;/" -e "s/GROUP_W = 6;/GROUP_W = 2;/" rtl/pkg/ksc_pkg.sv
exec -expect-return 0 -- grep -q "TABLE_DEPTH = 4;" rtl/pkg/ksc_pkg.sv
exec -expect-return 0 -- grep -q "GROUP_W = 2;" rtl/pkg/ksc_pkg.sv
read_slang -D FORMAL --unroll-limit 100000 -f dv/formal/ksc_sched_formal.f --top ksc_sched_formal -G RESET_CYCLES=2
opt_clean
prep -top ksc_sched_formal
chformal -assert -remove
chformal -cover -remove c:* c:*c_decoded_record* %d

[files]
rtl rtl
dv/formal dv/formal
