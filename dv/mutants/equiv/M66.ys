# ----------------------------------------------------------------------------
# M66.ys : mutant M66 against the unmutated LLR array
# ----------------------------------------------------------------------------
# The extra pass of a stage bank's write loop takes beat BEATS, which the bank has no lanes for, so
# every write of that pass falls outside the bank and is dropped. The array is read with its
# interface ports as top-level ports, so that every input is free. Every signal is matched by name
# and each match is proved from the matches one and two cycles around it.

# gold, the unchanged sources
read_slang rtl/pkg/ksc_pkg.sv rtl/core/ksc_core_pkg.sv rtl/if/ksc_chan_if.sv rtl/core/ksc_core_ctl_if.sv rtl/core/ksc_core_step_if.sv rtl/core/ksc_core_path_if.sv rtl/core/ksc_core_node_stat.sv rtl/core/ksc_llr_array.sv --allow-toplevel-iface-ports --unroll-limit=100000 --top ksc_llr_array
prep -flatten -top ksc_llr_array
setundef -undriven -undef
rename ksc_llr_array gold
write_rtlil gold.il
design -reset

# gate, the row's tree
read_slang mutant/rtl/pkg/ksc_pkg.sv mutant/rtl/core/ksc_core_pkg.sv mutant/rtl/if/ksc_chan_if.sv mutant/rtl/core/ksc_core_ctl_if.sv mutant/rtl/core/ksc_core_step_if.sv mutant/rtl/core/ksc_core_path_if.sv mutant/rtl/core/ksc_core_node_stat.sv mutant/rtl/core/ksc_llr_array.sv --allow-toplevel-iface-ports --unroll-limit=100000 --top ksc_llr_array
prep -flatten -top ksc_llr_array
setundef -undriven -undef
rename ksc_llr_array gate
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
