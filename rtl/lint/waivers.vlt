`verilator_config
// Lint waivers. Each names the rule, the files and the reason.

// Shared constants: every unit imports the packages, none uses all of them.
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/*"

// desc_unpack reads the documented fields of a descriptor beat; the rest are reserved bits.
lint_off -rule UNUSEDSIGNAL -file "*rtl/pkg/ksc_pkg.sv" -match "*'beat'*"

// TKEEP is ignored by design: every beat writes one whole buffer row.
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/ksc_axis_if.sv" -match "*'tkeep'*"

// ARID and RID carry the 3-bit ring index in a 4-bit field; RRESP bit 0 only tells EXOKAY from OKAY.
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/ksc_axi_rd_if.sv" -match "*'rid'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/ksc_axi_rd_if.sv" -match "*'rresp'*"

// Result group, start group and cycle count are read by the checkers and the testbenches only.
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/ksc_dec_if.sv" -match "*'res_group'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/ksc_dec_if.sv" -match "*'start_group'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/ksc_dec_if.sv" -match "*'res_cycles'*"

// Rate recovery and code construction always finish an accepted job, so neither reads the cancel flags.
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/ksc_job_if.sv" -match "*'cancel'*"

// Rate recovery is given each UCI segment's first LLR, so the segment index serves the scheduler's own units only.
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/ksc_job_if.sv" -match "*'uci_seg'*"

// The CRC stage takes a node's bit count from the info interface a cycle ahead, so the path
// manager's count on the bits interface is read only by the CRC checker, which compares the two.
lint_off -rule UNUSEDSIGNAL -file "*rtl/core/ksc_core_bits_if.sv" -match "*'count'*"

// The pointer rows copy through the parent's one-bit form, so the encoded parent on the path
// interface is read only by the array checker, which compares the two.
lint_off -rule UNUSEDSIGNAL -file "*rtl/core/ksc_core_path_if.sv" -match "*'copy_parent'*"
