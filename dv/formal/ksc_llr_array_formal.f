rtl/pkg/ksc_pkg.sv
rtl/core/ksc_core_pkg.sv
rtl/if/ksc_chan_if.sv
rtl/core/ksc_core_ctl_if.sv
rtl/core/ksc_core_step_if.sv
rtl/core/ksc_core_path_if.sv
rtl/core/ksc_core_node_stat.sv
rtl/core/ksc_llr_array.sv
dv/formal/ksc_llr_array_formal.sv
