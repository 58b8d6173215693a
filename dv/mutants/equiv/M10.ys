# ----------------------------------------------------------------------------
# M10.ys : mutant M10 against the unmutated path manager
# ----------------------------------------------------------------------------
# The narrower cast drops bit 9 of node_info_bits, which only a rate-1 node of 512 leaves or an SPC
# node of 1,024 leaves or more sets. The sum is still formed at the width of its widest operand, so
# every node within the size limits of its type keeps its frozen count. The proof has two steps,
# each on a whole unit at full size. The tree controller, which alone drives the path manager's
# node port in the core, is proved by induction to keep every node within those limits. The path
# manager is then proved equal to the row's copy for every input that keeps to them (its
# wrapper's assumption with NODE_SIZES set).

# tree controller, node sizes
read_slang rtl/pkg/ksc_pkg.sv rtl/pkg/ksc_tables_pkg.sv rtl/core/ksc_core_pkg.sv rtl/core/ksc_core_ctl_if.sv rtl/core/ksc_core_step_if.sv rtl/core/ksc_core_node_if.sv rtl/core/ksc_core_bits_if.sv rtl/core/ksc_tree_ctrl.sv dv/mutants/equiv/ksc_tree_ctrl_node_chk.sv --allow-toplevel-iface-ports --unroll-limit=100000 --top ksc_tree_ctrl
prep -flatten -top ksc_tree_ctrl
async2sync
sat -tempinduct -prove-asserts -set-at 1 rst_n 0 -seq 1 -maxsteps 4 -verify
design -reset

# gold, the unchanged sources
read_slang rtl/pkg/ksc_pkg.sv rtl/pkg/ksc_tables_pkg.sv rtl/core/ksc_core_pkg.sv rtl/core/ksc_core_ctl_if.sv rtl/core/ksc_core_node_if.sv rtl/core/ksc_core_path_if.sv rtl/core/ksc_core_bits_if.sv rtl/core/ksc_core_info_if.sv rtl/core/ksc_core_final_if.sv rtl/core/ksc_core_select.sv rtl/core/ksc_core_psum.sv rtl/core/ksc_core_uci_path.sv rtl/core/ksc_path_mgr.sv dv/mutants/equiv/ksc_path_mgr_flat.sv --blackboxed-module ksc_core_select --blackboxed-module ksc_core_psum --unroll-limit=100000 -G NODE_SIZES=1 --top ksc_path_mgr_flat
prep -flatten -top ksc_path_mgr_flat
setundef -undriven -undef
rename ksc_path_mgr_flat gold
write_rtlil gold.il
design -reset

# gate, the row's tree
read_slang mutant/rtl/pkg/ksc_pkg.sv mutant/rtl/pkg/ksc_tables_pkg.sv mutant/rtl/core/ksc_core_pkg.sv mutant/rtl/core/ksc_core_ctl_if.sv mutant/rtl/core/ksc_core_node_if.sv mutant/rtl/core/ksc_core_path_if.sv mutant/rtl/core/ksc_core_bits_if.sv mutant/rtl/core/ksc_core_info_if.sv mutant/rtl/core/ksc_core_final_if.sv mutant/rtl/core/ksc_core_select.sv mutant/rtl/core/ksc_core_psum.sv mutant/rtl/core/ksc_core_uci_path.sv mutant/rtl/core/ksc_path_mgr.sv dv/mutants/equiv/ksc_path_mgr_flat.sv --blackboxed-module ksc_core_select --blackboxed-module ksc_core_psum --unroll-limit=100000 -G NODE_SIZES=1 --top ksc_path_mgr_flat
prep -flatten -top ksc_path_mgr_flat
setundef -undriven -undef
rename ksc_path_mgr_flat gate
read_rtlil -overwrite gold.il

# Every signal is matched by name and the cells that are alike on both sides are merged, RTL
# cells included, so that SAT proves only the matches that the fault can reach. Registers are
# merged forward only, because a backward merge of frozen_q would demand equal inputs in cycles
# without a node, where the assumption does not hold. Induction reads only the cone of the
# frozen count, since the selection black box has no SAT model.
equiv_make gold gate equiv
hierarchy -top equiv
async2sync
equiv_struct -icells -fwonly $dff
opt_clean
equiv_simple -seq 2 -set-assumes
equiv_induct -seq 2 -set-assumes w:node.frozen %ci* t:$assume %ci* %u
equiv_status -assert
