# ----------------------------------------------------------------------------
# M04.eqy : mutant M04 against the unmutated CRC select
# ----------------------------------------------------------------------------
# The mutant's extra loop pass writes only past the end of abs_q and beats_q, so every register
# and output is expected to match. The select is read alone, its interface ports taken as
# top-level ports with every input free. The gate is the row's tree in mutant/.

[gold]
read_slang rtl/pkg/ksc_pkg.sv rtl/pkg/ksc_tables_pkg.sv rtl/core/ksc_core_pkg.sv rtl/core/ksc_core_ctl_if.sv rtl/core/ksc_core_bits_if.sv rtl/core/ksc_core_info_if.sv rtl/core/ksc_core_final_if.sv rtl/core/ksc_crc_select.sv --allow-toplevel-iface-ports --top ksc_crc_select
prep -flatten -top ksc_crc_select

[gate]
read_slang rtl/pkg/ksc_pkg.sv rtl/pkg/ksc_tables_pkg.sv rtl/core/ksc_core_pkg.sv rtl/core/ksc_core_ctl_if.sv rtl/core/ksc_core_bits_if.sv rtl/core/ksc_core_info_if.sv rtl/core/ksc_core_final_if.sv mutant/rtl/core/ksc_crc_select.sv --allow-toplevel-iface-ports --top ksc_crc_select
prep -flatten -top ksc_crc_select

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
