rtl/pkg/ksc_pkg.sv
rtl/pbch/ksc_pbch_pkg.sv
rtl/pbch/ksc_pbch_tables_pkg.sv
rtl/pbch/ksc_pbch_mib.sv
rtl/sched/ksc_sched_pkg.sv
rtl/if/ksc_ring_if.sv
rtl/if/ksc_ctx_if.sv
rtl/if/ksc_fill_if.sv
rtl/if/ksc_axi_rd_if.sv
rtl/if/ksc_job_if.sv
rtl/if/ksc_dec_if.sv
rtl/if/ksc_rec_if.sv
rtl/if/ksc_evt_if.sv
rtl/sched/ksc_sched_beat_if.sv
rtl/sched/ksc_sched_cancel_if.sv
rtl/sched/ksc_sched_ins_if.sv
rtl/sched/ksc_sched_free_if.sv
rtl/sched/ksc_sched_stat_if.sv
rtl/sched/ksc_sched_disp_if.sv
rtl/sched/ksc_sched_ret_if.sv
rtl/sched/ksc_sched_event_if.sv
rtl/sched/ksc_sched_core_if.sv
rtl/sched/ksc_sched_fetch.sv
rtl/sched/ksc_sched_check.sv
rtl/sched/ksc_sched_age.sv
rtl/sched/ksc_sched_table.sv
rtl/sched/ksc_sched_dispatch.sv
rtl/sched/ksc_sched_retire.sv
rtl/sched/ksc_sched_timer.sv
rtl/sched/ksc_sched.sv
