-f rtl/base.f
-f rtl/models.f
-f rtl/tree/tree.f
dv/common/ume_tb_crypto_pkg.sv
dv/unit/walker/tb_walker_env.sv
dv/unit/walker/tb_walker_slow_write.sv
dv/props/ume_walker_props.sv
dv/props/ume_walker_bound_props.sv
