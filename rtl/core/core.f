rtl/pkg/ksc_pkg.sv
rtl/pkg/ksc_tables_pkg.sv
rtl/core/ksc_core_pkg.sv
rtl/if/ksc_chan_if.sv
rtl/if/ksc_code_if.sv
rtl/if/ksc_ctx_if.sv
rtl/if/ksc_dec_if.sv
rtl/if/ksc_pay_if.sv
rtl/core/ksc_core_ctl_if.sv
rtl/core/ksc_core_step_if.sv
rtl/core/ksc_core_node_if.sv
rtl/core/ksc_core_path_if.sv
rtl/core/ksc_core_bits_if.sv
rtl/core/ksc_core_info_if.sv
rtl/core/ksc_core_final_if.sv
rtl/core/ksc_core_node_stat.sv
rtl/core/ksc_core_select.sv
rtl/core/ksc_core_psum.sv
rtl/core/ksc_core_uci_path.sv
rtl/core/ksc_tree_ctrl.sv
rtl/core/ksc_llr_array.sv
rtl/core/ksc_path_mgr.sv
rtl/core/ksc_crc_select.sv
rtl/core/ksc_gate.sv
rtl/core/ksc_core.sv
