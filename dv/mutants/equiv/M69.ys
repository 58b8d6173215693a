# ----------------------------------------------------------------------------
# M69.ys : mutant M69 against the unmutated path manager
# ----------------------------------------------------------------------------
# The extra pass of the sum network's pairwise compare loop writes row LIST_MAX of sum_ge, which has
# no such row, so it changes nothing. The path manager is read through the flat
# wrapper of M42 with the selection and the partial sums as black boxes. Every signal is matched by
# name and each match is proved from the matches one and two cycles around it.

read_slang rtl/pkg/ksc_pkg.sv rtl/pkg/ksc_tables_pkg.sv rtl/core/ksc_core_pkg.sv rtl/core/ksc_core_ctl_if.sv rtl/core/ksc_core_node_if.sv rtl/core/ksc_core_path_if.sv rtl/core/ksc_core_bits_if.sv rtl/core/ksc_core_info_if.sv rtl/core/ksc_core_final_if.sv rtl/core/ksc_core_select.sv rtl/core/ksc_core_psum.sv rtl/core/ksc_core_uci_path.sv rtl/core/ksc_path_mgr.sv dv/mutants/equiv/ksc_path_mgr_flat.sv --blackboxed-module ksc_core_select --blackboxed-module ksc_core_psum --unroll-limit=100000 --top ksc_path_mgr_flat
prep -flatten -top ksc_path_mgr_flat
setundef -undriven -undef
rename ksc_path_mgr_flat gold
write_rtlil gold.il
design -reset

# gate, the row's tree
read_slang mutant/rtl/pkg/ksc_pkg.sv mutant/rtl/pkg/ksc_tables_pkg.sv mutant/rtl/core/ksc_core_pkg.sv mutant/rtl/core/ksc_core_ctl_if.sv mutant/rtl/core/ksc_core_node_if.sv mutant/rtl/core/ksc_core_path_if.sv mutant/rtl/core/ksc_core_bits_if.sv mutant/rtl/core/ksc_core_info_if.sv mutant/rtl/core/ksc_core_final_if.sv mutant/rtl/core/ksc_core_select.sv mutant/rtl/core/ksc_core_psum.sv mutant/rtl/core/ksc_core_uci_path.sv mutant/rtl/core/ksc_path_mgr.sv dv/mutants/equiv/ksc_path_mgr_flat.sv --blackboxed-module ksc_core_select --blackboxed-module ksc_core_psum --unroll-limit=100000 --top ksc_path_mgr_flat
prep -flatten -top ksc_path_mgr_flat
setundef -undriven -undef
rename ksc_path_mgr_flat gate
read_rtlil -overwrite gold.il

# proof
equiv_make gold gate equiv
hierarchy -top equiv
async2sync
equiv_struct
opt_clean
equiv_simple -seq 2
equiv_induct -seq 2
equiv_status -assert
