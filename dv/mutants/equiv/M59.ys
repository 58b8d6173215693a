# ----------------------------------------------------------------------------
# M59.ys : mutant M59 against the unmutated result payload block
# ----------------------------------------------------------------------------
# The extra pass writes beat BUF_BEATS of each core's buffer, which has no such beat, so it
# changes nothing. The block is read alone, its interface ports taken as top-level ports with
# every input free. Every signal is matched by name, the cells that are alike on both sides are
# merged (equiv_struct), and each remaining match is proved from the matches one and two cycles
# around it.

# gold, the unchanged sources
read_slang rtl/pkg/ksc_pkg.sv rtl/if/ksc_pay_if.sv rtl/result/ksc_result_payload.sv --allow-toplevel-iface-ports --unroll-limit=100000 --top ksc_result_payload
prep -flatten -top ksc_result_payload
setundef -undriven -undef
rename ksc_result_payload gold
write_rtlil gold.il
design -reset

# gate, the row's tree
read_slang mutant/rtl/pkg/ksc_pkg.sv mutant/rtl/if/ksc_pay_if.sv mutant/rtl/result/ksc_result_payload.sv --allow-toplevel-iface-ports --unroll-limit=100000 --top ksc_result_payload
prep -flatten -top ksc_result_payload
setundef -undriven -undef
rename ksc_result_payload gate
read_rtlil -overwrite gold.il

# proof
equiv_make gold gate equiv
hierarchy -top equiv
async2sync
equiv_struct
equiv_simple -seq 2
equiv_induct -seq 2
equiv_status -assert
