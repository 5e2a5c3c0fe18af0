-f rtl/base.f
-f rtl/models.f
-f rtl/front/front.f
dv/common/ume_tb_crypto_pkg.sv
dv/unit/tracker/tb_tracker.sv
dv/props/ume_tracker_props.sv
dv/props/ume_tracker_merge_props.sv
