-f rtl/ume.f
-f rtl/models.f
dv/unit/lib/tb_wrappers.sv
