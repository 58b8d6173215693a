# ----------------------------------------------------------------------------
# M34.ys : mutant M34 against the register block it was drawn from
# ----------------------------------------------------------------------------
# The mutant's loop also runs for c = NUM_CARRIERS, where ring_sel[c] and the shadow arrays
# have no element, so the extra pass writes nothing. The block is read alone, its interface ports
# taken as top-level ports with every input free. Every signal is matched by name and each match
# is proved from the matches one and two cycles around it, as in eqy's partitions, but in one
# process. Partitioning this block alone took eqy about five minutes.

# gold, the unchanged sources
read_slang rtl/pkg/ksc_pkg.sv rtl/if/ksc_apb_if.sv rtl/if/ksc_ctx_if.sv rtl/if/ksc_ring_if.sv rtl/if/ksc_res_if.sv rtl/if/ksc_evt_if.sv rtl/regs/ksc_regs.sv --allow-toplevel-iface-ports --top ksc_regs
prep -flatten -top ksc_regs
setundef -undriven -undef
rename ksc_regs gold
write_rtlil gold.il
design -reset

# gate, the row's tree
read_slang mutant/rtl/pkg/ksc_pkg.sv mutant/rtl/if/ksc_apb_if.sv mutant/rtl/if/ksc_ctx_if.sv mutant/rtl/if/ksc_ring_if.sv mutant/rtl/if/ksc_res_if.sv mutant/rtl/if/ksc_evt_if.sv mutant/rtl/regs/ksc_regs.sv --allow-toplevel-iface-ports --top ksc_regs
prep -flatten -top ksc_regs
setundef -undriven -undef
rename ksc_regs gate
read_rtlil -overwrite gold.il

# proof
equiv_make gold gate equiv
hierarchy -top equiv
async2sync
equiv_simple -seq 2
equiv_induct -seq 2
equiv_status -assert
