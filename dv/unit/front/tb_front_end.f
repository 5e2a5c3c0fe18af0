-f rtl/base.f
-f rtl/models.f
-f rtl/front/front.f
dv/unit/front/tb_front_end.sv
