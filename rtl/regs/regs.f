rtl/regs/ksc_regs.sv
