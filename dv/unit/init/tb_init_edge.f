+define+INIT_EDGE
-f rtl/base.f
-f rtl/models.f
-f rtl/init/ume_init.f
-f dv/unit/common/standins.f
dv/unit/init/tb_init.sv
dv/props/ume_init_props.sv
