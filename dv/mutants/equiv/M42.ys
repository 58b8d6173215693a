# ----------------------------------------------------------------------------
# M42.ys : mutant M42 against the unmutated path manager
# ----------------------------------------------------------------------------
# The extra pass of the UCI path's bank loop writes element NODE_BITS of bank_on, bank_row and
# bank_bit, which have no such element, and its local position is read nowhere after the loop.
# The UCI path is proved inside the path manager, whose selection and partial-sum submodules are
# read from the same files on both sides and kept as black boxes. Every signal is matched by
# name, the cells that are alike on both sides are merged (equiv_struct), and each remaining
# match is proved from the matches one and two cycles around it.

# gold, the unchanged sources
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
