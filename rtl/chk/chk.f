rtl/chk/ksc_core_chk.sv
rtl/chk/ksc_core_path_chk.sv
rtl/chk/ksc_core_array_chk.sv
rtl/chk/ksc_core_stat_chk.sv
rtl/chk/ksc_core_crc_chk.sv
rtl/chk/ksc_core_bind.sv
rtl/chk/ksc_gate_chk.sv
dv/unit/gate/ksc_gate_bind.sv
rtl/chk/ksc_softbuf_chk.sv
rtl/chk/ksc_rate_recovery_chk.sv
rtl/chk/ksc_front_bind.sv
rtl/chk/ksc_code_build_chk.sv
rtl/chk/ksc_code_build_pc_chk.sv
rtl/chk/ksc_code_build_done_chk.sv
dv/unit/codebuild/ksc_code_build_bind.sv
rtl/chk/ksc_sched_chk.sv
rtl/chk/ksc_sched_bind.sv
rtl/chk/ksc_regs_chk.sv
rtl/chk/ksc_result_writer_chk.sv
rtl/chk/ksc_regs_bind.sv
rtl/chk/ksc_pbch_mib_chk.sv
rtl/chk/ksc_pbch_bind.sv
rtl/chk/ksc_pay_order_chk.sv
rtl/chk/ksc_top_bind.sv
