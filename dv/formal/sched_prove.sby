# ----------------------------------------------------------------------------
# sched_prove.sby : scheduler properties by k-induction, 4-entry table
# ----------------------------------------------------------------------------

# k-induction over 4 steps. The a_inv_ assertions of the harness are the strengthening
# invariants and are proved along with the properties that need them.

[options]
mode prove
depth 4
multiclock off
timeout 900

[engines]
smtbmc bitwuzla

[script]
exec -- sed -i -e "s/TABLE_DEPTH = 64;/TABLE_DEPTH = 4;/" -e "s/GROUP_W = 6;/GROUP_W = 2;/" rtl/pkg/ksc_pkg.sv
exec -expect-return 0 -- grep -q "TABLE_DEPTH = 4;" rtl/pkg/ksc_pkg.sv
exec -expect-return 0 -- grep -q "GROUP_W = 2;" rtl/pkg/ksc_pkg.sv
read_slang -D FORMAL --unroll-limit 100000 -f dv/formal/ksc_sched_formal.f --top ksc_sched_formal -G RESET_CYCLES=1 -G INVARIANTS=1 -G UCI_ON=0
opt_clean
prep -top ksc_sched_formal
select -set proved c:*a_inv_* c:*a_beat_inserted* c:*a_insert_has_entry* c:*a_insert_free_entry* c:*a_handoff_once* c:*a_state_matches_scoreboard* c:*a_bounded_retire* c:*a_held_covers_table* c:*a_held_max* c:*a_cap_at_issue* c:*a_bursts_outstanding* c:*a_fetch_in_order* c:*a_fetch_disabled* c:*a_no_dispatch_disabled* c:*a_cons_behind_* c:*a_cons_returned* c:*a_ar_* c:*a_error_retire_bound* c:*a_error_code* c:*a_rec_fetched* c:*a_rec_once* c:*a_job_held* c:*a_rec_held* c:*a_rec_mib_fields* c:*a_waiting_not_cancelled* c:*a_start_claimed* c:*a_one_buffer* c:*a_result_has_group* c:*a_ready_with_result* c:*a_arvalid_reset* c:*a_rready_reset* c:*a_arvalid_rising* c:*a_rready_rising* %u %u %u %u %u %u %u %u %u %u %u %u %u %u %u %u %u %u %u %u %u %u %u %u %u %u %u %u %u %u %u %u
chformal -assert -remove t:$check @proved %d

[files]
rtl rtl
dv/formal dv/formal
