-f rtl/base.f
rtl/meta/ume_ctr_update.sv
formal/rebase/rebase_formal.sv
dv/unit/ctr_update/rebase_formal_props.sv
dv/unit/ctr_update/tb_rebase_props.sv
