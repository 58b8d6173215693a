# ----------------------------------------------------------------------------
# M10.ys : mutant M10 against the unmutated path manager
# ----------------------------------------------------------------------------
# node_info_bits is at most 8, so the narrower cast keeps its value and the sum is still formed
# at the width of its widest operand. The path manager is read alone, its interface ports taken
# as top-level ports with every input free. The selection and partial-sum submodules are read
# from the same files on both sides and kept as black boxes, so the proof covers the path
# manager's own logic, which holds the mutated line. Every signal is matched by name and each
# match is proved from the matches one and two cycles around it, as in eqy's partitions, but in
# one process, which takes a fifth of eqy's processor time on this design.

# gold, the unchanged sources
read_slang rtl/pkg/ksc_pkg.sv rtl/pkg/ksc_tables_pkg.sv rtl/core/ksc_core_pkg.sv rtl/core/ksc_core_ctl_if.sv rtl/core/ksc_core_node_if.sv rtl/core/ksc_core_path_if.sv rtl/core/ksc_core_bits_if.sv rtl/core/ksc_core_info_if.sv rtl/core/ksc_core_final_if.sv rtl/core/ksc_core_select.sv rtl/core/ksc_core_psum.sv rtl/core/ksc_path_mgr.sv --allow-toplevel-iface-ports --blackboxed-module ksc_core_select --blackboxed-module ksc_core_psum --unroll-limit=100000 --top ksc_path_mgr
prep -flatten -top ksc_path_mgr
setundef -undriven -undef
rename ksc_path_mgr gold
write_rtlil gold.il
design -reset

# gate, the row's tree
read_slang mutant/rtl/pkg/ksc_pkg.sv mutant/rtl/pkg/ksc_tables_pkg.sv mutant/rtl/core/ksc_core_pkg.sv mutant/rtl/core/ksc_core_ctl_if.sv mutant/rtl/core/ksc_core_node_if.sv mutant/rtl/core/ksc_core_path_if.sv mutant/rtl/core/ksc_core_bits_if.sv mutant/rtl/core/ksc_core_info_if.sv mutant/rtl/core/ksc_core_final_if.sv mutant/rtl/core/ksc_core_select.sv mutant/rtl/core/ksc_core_psum.sv mutant/rtl/core/ksc_path_mgr.sv --allow-toplevel-iface-ports --blackboxed-module ksc_core_select --blackboxed-module ksc_core_psum --unroll-limit=100000 --top ksc_path_mgr
prep -flatten -top ksc_path_mgr
setundef -undriven -undef
rename ksc_path_mgr gate
read_rtlil -overwrite gold.il

# proof
equiv_make gold gate equiv
hierarchy -top equiv
async2sync
equiv_simple -seq 2
equiv_induct -seq 2
equiv_status -assert
