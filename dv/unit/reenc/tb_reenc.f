-f rtl/base.f
-f rtl/models.f
-f rtl/reenc/reenc.f
dv/common/ume_tb_crypto_pkg.sv
dv/unit/reenc/tb_reenc.sv
dv/props/ume_reenc_props.sv
