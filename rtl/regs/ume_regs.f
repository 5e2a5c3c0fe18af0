rtl/regs/ume_regs.sv
rtl/regs/ume_qchannel.sv
