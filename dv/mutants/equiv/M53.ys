# ----------------------------------------------------------------------------
# M53.ys : mutant M53 against the unmutated deinterleaver
# ----------------------------------------------------------------------------
# The extra pass writes lane GROUP_LLRS of d0_distance and d0_sum_arg, which have no such element,
# so it changes nothing. The RAM wrappers are read from the same files on both sides and kept as
# black boxes. Every signal is matched by name and each match is proved from the matches one and two
# cycles around it.

# gold, the unchanged sources
read_slang rtl/pkg/ksc_pkg.sv rtl/pkg/ksc_tables_pkg.sv rtl/front/ksc_rate_recovery_pkg.sv rtl/lib/macros/fakeram7_256x32.sv rtl/lib/ksc_ram_sp.sv rtl/front/ksc_rate_recovery_bil.sv --blackboxed-module ksc_ram_sp --unroll-limit=100000 --top ksc_rate_recovery_bil
prep -flatten -top ksc_rate_recovery_bil
setundef -undriven -undef
rename ksc_rate_recovery_bil gold
write_rtlil gold.il
design -reset

# gate, the row's tree
read_slang mutant/rtl/pkg/ksc_pkg.sv mutant/rtl/pkg/ksc_tables_pkg.sv mutant/rtl/front/ksc_rate_recovery_pkg.sv mutant/rtl/lib/macros/fakeram7_256x32.sv mutant/rtl/lib/ksc_ram_sp.sv mutant/rtl/front/ksc_rate_recovery_bil.sv --blackboxed-module ksc_ram_sp --unroll-limit=100000 --top ksc_rate_recovery_bil
prep -flatten -top ksc_rate_recovery_bil
setundef -undriven -undef
rename ksc_rate_recovery_bil gate
read_rtlil -overwrite gold.il

# proof
equiv_make gold gate equiv
hierarchy -top equiv
async2sync
equiv_simple -seq 2
equiv_induct -seq 2
equiv_status -assert
