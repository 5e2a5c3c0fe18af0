rtl/regs/ume_regs.sv
