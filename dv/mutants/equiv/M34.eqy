# ----------------------------------------------------------------------------
# M34.eqy : mutant M34 against the register block it was drawn from
# ----------------------------------------------------------------------------
# The mutant's loop also runs for c = NUM_CARRIERS, where ring_sel[c] and the
# shadow arrays have no element, so the extra pass writes nothing. The mutated
# copy is made under build/equiv and the product source is the gold design.

[gold]
read_slang rtl/pkg/ksc_pkg.sv rtl/if/ksc_apb_if.sv rtl/if/ksc_ctx_if.sv rtl/if/ksc_ring_if.sv rtl/if/ksc_res_if.sv rtl/if/ksc_evt_if.sv rtl/regs/ksc_regs.sv dv/mutants/equiv/ksc_regs_equiv.sv --top ksc_regs_equiv
prep -top ksc_regs_equiv

[gate]
exec -- mkdir -p build/equiv/M34
exec -- sed "456s/for (int c = 0; c < NUM_CARRIERS; c++) begin/for (int c = 0; c <= NUM_CARRIERS; c++) begin/" rtl/regs/ksc_regs.sv > build/equiv/M34/ksc_regs.sv
exec -expect-return 0 -- grep -q "c <= NUM_CARRIERS" build/equiv/M34/ksc_regs.sv
read_slang rtl/pkg/ksc_pkg.sv rtl/if/ksc_apb_if.sv rtl/if/ksc_ctx_if.sv rtl/if/ksc_ring_if.sv rtl/if/ksc_res_if.sv rtl/if/ksc_evt_if.sv build/equiv/M34/ksc_regs.sv dv/mutants/equiv/ksc_regs_equiv.sv --top ksc_regs_equiv
prep -top ksc_regs_equiv

[strategy sat]
use sat
depth 1
