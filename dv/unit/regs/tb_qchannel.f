-f rtl/base.f
-f rtl/models.f
-f rtl/regs/ume_regs.f
dv/unit/regs/tb_qchannel.sv
