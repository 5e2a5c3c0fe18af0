[tasks]
bound
reach

[options]
bound: mode bmc
bound: depth 320
reach: mode cover
reach: depth 40

[engines]
bound: abc bmc3
reach: smtbmc yices

[script]
read_slang --ignore-assertions --top ume_walker_small rtl/ume_pkg.sv rtl/lib/ume_ram_1p.sv rtl/lib/ume_ram_1r1w.sv ume_clock_gate.sv -f rtl/models.f -f rtl/tree/tree.f ume_walker_small.sv
rename ume_walker_small unit_under_proof
read_slang --blackboxed-module ume_walker_small --top walker_formal rtl/ume_pkg.sv rtl/lib/ume_ram_1p.sv rtl/lib/ume_ram_1r1w.sv ume_clock_gate.sv -f rtl/models.f -f rtl/tree/tree.f ume_walker_small.sv walker_formal.sv
chtype -map ume_walker_small unit_under_proof walker_formal/t:ume_walker_small
prep -top walker_formal
memory_map
opt -fast
techmap t:$shiftx
setundef -zero

[files]
../../rtl
../common/ume_clock_gate.sv
ume_walker_small.sv
walker_formal.sv
