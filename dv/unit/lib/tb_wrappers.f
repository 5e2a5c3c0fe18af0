-f rtl/base.f
-f rtl/models.f
dv/unit/lib/tb_wrappers.sv
