-f rtl/base.f
-f rtl/models.f
rtl/meta/ume_ctr_update.sv
dv/unit/ctr_update/tb_ctr_update.sv
