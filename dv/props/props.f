dv/props/ume_tracker_props.sv
dv/props/ume_ctr_cache_props.sv
dv/props/ume_reenc_props.sv
dv/props/ume_tree_top_props.sv
dv/props/ume_init_props.sv
dv/props/ume_walker_props.sv
dv/props/ume_tracker_merge_props.sv
dv/props/ume_walker_bound_props.sv
