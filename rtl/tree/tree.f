rtl/tree/ume_tree_top.sv
rtl/tree/ume_node_cache.sv
rtl/tree/ume_walk_hash.sv
rtl/tree/ume_walk_wb.sv
rtl/tree/ume_walker.sv
