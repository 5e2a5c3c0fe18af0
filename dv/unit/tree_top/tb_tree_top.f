-f rtl/base.f
-f rtl/models.f
-f rtl/tree/tree.f
dv/unit/tree_top/tb_tree_top.sv
dv/props/ume_tree_top_props.sv
