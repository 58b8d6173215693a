# M05 against the unmutated CRC select. The mutant's extra loop pass reads pass_q[r][8] and
# beats_q[l][8], past the end of both. The simulators read 0 (two-state) or X, which fails the
# if (four-state), so wins is unchanged and no test can tell the two apart. Synthesis may give
# the undefined bit either value, and this proof does the same, so it is expected to fail on
# result_q. The mutant is therefore not equivalent and stays a survivor.

[gold]
read_slang rtl/pkg/ksc_pkg.sv rtl/pkg/ksc_tables_pkg.sv rtl/core/ksc_core_pkg.sv rtl/core/ksc_core_ctl_if.sv rtl/core/ksc_core_bits_if.sv rtl/core/ksc_core_info_if.sv rtl/core/ksc_core_final_if.sv rtl/core/ksc_crc_select.sv dv/mutants/equiv/ksc_crc_select_flat.sv --top ksc_crc_select_flat
prep -flatten -top ksc_crc_select_flat

[gate]
!python3 dv/mutants/equiv/apply.py M05 build/mutants/equiv/M05
read_slang rtl/pkg/ksc_pkg.sv rtl/pkg/ksc_tables_pkg.sv rtl/core/ksc_core_pkg.sv rtl/core/ksc_core_ctl_if.sv rtl/core/ksc_core_bits_if.sv rtl/core/ksc_core_info_if.sv rtl/core/ksc_core_final_if.sv build/mutants/equiv/M05/ksc_crc_select.sv dv/mutants/equiv/ksc_crc_select_flat.sv --top ksc_crc_select_flat
prep -flatten -top ksc_crc_select_flat

# One partition per matched signal. The plain SAT solver proves most of them quickly, and the
# word-level solver takes the partitions that it gives up on.
[partition *]
merge * \0

[strategy sat]
use sat
depth 2
timeout 20

[strategy bitwuzla]
use sby
depth 2
engine smtbmc bitwuzla
