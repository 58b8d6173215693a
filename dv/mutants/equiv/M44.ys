# ----------------------------------------------------------------------------
# M44.ys : mutant M44 against the unmutated parity-check picker
# ----------------------------------------------------------------------------
# The extra pass of each level reads only lanes past the last pair and writes one node past the
# last one of the next level, which no later pair and no output reads. Every signal is matched by
# name and each match is proved from the matches one and two cycles around it.

# gold, the unchanged sources
read_slang rtl/pkg/ksc_pkg.sv rtl/front/ksc_code_build_pc.sv --top ksc_code_build_pc
prep -flatten -top ksc_code_build_pc
setundef -undriven -undef
rename ksc_code_build_pc gold
write_rtlil gold.il
design -reset

# gate, the row's tree
read_slang mutant/rtl/pkg/ksc_pkg.sv mutant/rtl/front/ksc_code_build_pc.sv --top ksc_code_build_pc
prep -flatten -top ksc_code_build_pc
setundef -undriven -undef
rename ksc_code_build_pc gate
read_rtlil -overwrite gold.il

# proof
equiv_make gold gate equiv
hierarchy -top equiv
async2sync
equiv_simple -seq 2
equiv_induct -seq 2
equiv_status -assert
