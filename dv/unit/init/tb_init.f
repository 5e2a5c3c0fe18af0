-f rtl/base.f
-f rtl/models.f
-f rtl/init/ume_init.f
dv/common/ume_tb_crypto_pkg.sv
dv/unit/init/tb_init.sv
dv/props/ume_init_props.sv
