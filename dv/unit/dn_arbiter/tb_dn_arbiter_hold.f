+define+DN_RSP_HOLD
-f rtl/base.f
-f rtl/models.f
-f rtl/dn/ume_dn.f
dv/unit/dn_arbiter/tb_dn_arbiter.sv
