rtl/pkg/ksc_pkg.sv
rtl/pkg/ksc_tables_pkg.sv
rtl/if/ksc_apb_if.sv
rtl/if/ksc_axi_rd_if.sv
rtl/if/ksc_axi_wr_if.sv
rtl/if/ksc_axis_if.sv
rtl/if/ksc_chan_if.sv
rtl/if/ksc_code_if.sv
rtl/if/ksc_ctx_if.sv
rtl/if/ksc_dec_if.sv
rtl/if/ksc_pay_if.sv
rtl/if/ksc_evt_if.sv
rtl/if/ksc_fill_if.sv
rtl/if/ksc_job_if.sv
rtl/if/ksc_rec_if.sv
rtl/if/ksc_res_if.sv
rtl/if/ksc_ring_if.sv
rtl/if/ksc_sbrd_if.sv
rtl/lib/macros/fakeram7_256x32.sv
rtl/lib/ksc_ram_sp.sv
rtl/core/ksc_core_pkg.sv
rtl/core/ksc_core_ctl_if.sv
rtl/core/ksc_core_step_if.sv
rtl/core/ksc_core_node_if.sv
rtl/core/ksc_core_path_if.sv
rtl/core/ksc_core_bits_if.sv
rtl/core/ksc_core_info_if.sv
rtl/core/ksc_core_final_if.sv
rtl/core/ksc_gate.sv
rtl/core/ksc_core_node_stat.sv
rtl/core/ksc_core_select.sv
rtl/core/ksc_core_psum.sv
rtl/core/ksc_core_uci_path.sv
rtl/core/ksc_tree_ctrl.sv
rtl/core/ksc_llr_array.sv
rtl/core/ksc_path_mgr.sv
rtl/core/ksc_crc_select.sv
rtl/core/ksc_core.sv
rtl/front/ksc_softbuf.sv
rtl/front/ksc_rate_recovery_pkg.sv
rtl/front/ksc_rate_recovery_stage.sv
rtl/front/ksc_rate_recovery_intake.sv
rtl/front/ksc_rate_recovery_bil.sv
rtl/front/ksc_rate_recovery_drain.sv
rtl/front/ksc_rate_recovery.sv
rtl/front/ksc_code_build_beat.sv
rtl/front/ksc_code_build_frozen.sv
rtl/front/ksc_code_build_pc.sv
rtl/front/ksc_code_build_info.sv
rtl/front/ksc_code_build.sv
rtl/pbch/ksc_pbch_pkg.sv
rtl/pbch/ksc_pbch_tables_pkg.sv
rtl/pbch/ksc_pbch_mib.sv
rtl/sched/ksc_sched_pkg.sv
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
rtl/regs/ksc_regs.sv
rtl/result/ksc_result_payload.sv
rtl/result/ksc_result_writer.sv
rtl/top/ksc_top.sv
