# ----------------------------------------------------------------------------
# M10.eqy : mutant M10 against the unmutated path manager
# ----------------------------------------------------------------------------
# node_info_bits is at most 8, so the narrower cast keeps its value and the sum is still formed
# at the width of its widest operand. The selection and partial-sum submodules are read from the
# same files on both sides and kept as black boxes, so the proof covers the path manager's own
# logic, which holds the mutated line. The gate is the row's tree in mutant/.

[gold]
read_slang rtl/pkg/ksc_pkg.sv rtl/pkg/ksc_tables_pkg.sv rtl/core/ksc_core_pkg.sv rtl/core/ksc_core_ctl_if.sv rtl/core/ksc_core_node_if.sv rtl/core/ksc_core_path_if.sv rtl/core/ksc_core_bits_if.sv rtl/core/ksc_core_info_if.sv rtl/core/ksc_core_final_if.sv rtl/core/ksc_core_select.sv rtl/core/ksc_core_psum.sv rtl/core/ksc_path_mgr.sv dv/mutants/equiv/ksc_path_mgr_flat.sv --blackboxed-module ksc_core_select --blackboxed-module ksc_core_psum --unroll-limit=100000 --top ksc_path_mgr_flat
prep -flatten -top ksc_path_mgr_flat

[gate]
read_slang rtl/pkg/ksc_pkg.sv rtl/pkg/ksc_tables_pkg.sv rtl/core/ksc_core_pkg.sv rtl/core/ksc_core_ctl_if.sv rtl/core/ksc_core_node_if.sv rtl/core/ksc_core_path_if.sv rtl/core/ksc_core_bits_if.sv rtl/core/ksc_core_info_if.sv rtl/core/ksc_core_final_if.sv rtl/core/ksc_core_select.sv rtl/core/ksc_core_psum.sv mutant/rtl/core/ksc_path_mgr.sv dv/mutants/equiv/ksc_path_mgr_flat.sv --blackboxed-module ksc_core_select --blackboxed-module ksc_core_psum --unroll-limit=100000 --top ksc_path_mgr_flat
prep -flatten -top ksc_path_mgr_flat

# The default partitions, one per matched bit: merging them per signal crashes the partitioner
# on this design. The plain SAT solver proves most partitions quickly, and the word-level solver
# takes the partitions that it gives up on.

[strategy sat]
use sat
depth 2
timeout 20

[strategy bitwuzla]
use sby
depth 2
engine smtbmc bitwuzla
