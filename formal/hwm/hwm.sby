[tasks]
rise

[options]
rise: mode prove
rise: depth 2

[engines]
smtbmc yices

[script]
read_slang --ignore-assertions --top ume_tree_top_small ume_pkg.sv ume_tree_top.sv ume_tree_top_small.sv
rename ume_tree_top_small unit_under_proof
read_slang --blackboxed-module ume_tree_top_small --top hwm_formal ume_pkg.sv ume_tree_top.sv ume_tree_top_small.sv hwm_formal.sv
chtype -map ume_tree_top_small unit_under_proof hwm_formal/t:ume_tree_top_small
prep -top hwm_formal
memory_map
opt -fast

[files]
../../rtl/ume_pkg.sv
../../rtl/tree/ume_tree_top.sv
ume_tree_top_small.sv
hwm_formal.sv
