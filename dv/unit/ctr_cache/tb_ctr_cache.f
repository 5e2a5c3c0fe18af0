-f rtl/base.f
-f rtl/models.f
-f rtl/meta/meta.f
dv/unit/ctr_cache/tb_ctr_cache.sv
dv/props/ume_ctr_cache_props.sv
dv/unit/common/tb_meta_dram.sv
