rtl/tree/ume_walk_pkg.sv
rtl/tree/ume_tree_top.sv
rtl/tree/ume_node_cache.sv
rtl/tree/ume_walk_hash.sv
rtl/tree/ume_walk_wb.sv
rtl/tree/ume_walk_drop.sv
rtl/tree/ume_walk_commit.sv
rtl/tree/ume_walk_fetch.sv
rtl/tree/ume_walk_report.sv
rtl/tree/ume_walk_budget.sv
rtl/tree/ume_walk_port.sv
rtl/tree/ume_walk_slots.sv
rtl/tree/ume_walk_entries.sv
rtl/tree/ume_walker.sv
