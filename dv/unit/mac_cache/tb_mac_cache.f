-f rtl/base.f
-f rtl/models.f
-f rtl/meta/meta.f
dv/unit/mac_cache/tb_mac_cache.sv
dv/unit/common/tb_meta_dram.sv
