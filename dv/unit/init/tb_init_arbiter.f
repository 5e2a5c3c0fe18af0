+define+INIT_WITH_ARBITER
-f rtl/base.f
-f rtl/models.f
-f rtl/dn/ume_dn.f
-f rtl/init/ume_init.f
-f dv/unit/common/standins.f
dv/unit/init/tb_init.sv
dv/props/ume_init_props.sv
