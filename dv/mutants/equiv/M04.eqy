# M04 against the unmutated CRC select. The mutant's extra loop pass writes only past the end of
# abs_q and beats_q, so every register and output is expected to match.

[gold]
read_slang rtl/pkg/ksc_pkg.sv rtl/pkg/ksc_tables_pkg.sv rtl/core/ksc_core_pkg.sv rtl/core/ksc_core_ctl_if.sv rtl/core/ksc_core_bits_if.sv rtl/core/ksc_core_info_if.sv rtl/core/ksc_core_final_if.sv rtl/core/ksc_crc_select.sv dv/mutants/equiv/ksc_crc_select_flat.sv --top ksc_crc_select_flat
prep -flatten -top ksc_crc_select_flat

[gate]
!python3 dv/mutants/equiv/apply.py M04 build/mutants/equiv/M04
read_slang rtl/pkg/ksc_pkg.sv rtl/pkg/ksc_tables_pkg.sv rtl/core/ksc_core_pkg.sv rtl/core/ksc_core_ctl_if.sv rtl/core/ksc_core_bits_if.sv rtl/core/ksc_core_info_if.sv rtl/core/ksc_core_final_if.sv build/mutants/equiv/M04/ksc_crc_select.sv dv/mutants/equiv/ksc_crc_select_flat.sv --top ksc_crc_select_flat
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
