-f rtl/base.f
-f rtl/models.f
-f rtl/reenc/reenc.f
-f dv/unit/common/standins.f
dv/unit/reenc/tb_reenc.sv
dv/props/ume_reenc_props.sv
