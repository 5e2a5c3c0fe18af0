[tasks]
check
reach

[options]
check: mode bmc
check: depth 18
reach: mode cover
reach: depth 18

[engines]
check: abc bmc3
reach: smtbmc yices

[script]
read_slang --ignore-assertions --top ume_reenc_small ume_pkg.sv ume_clock_gate.sv ume_reenc_slot.sv ume_reenc.sv ume_reenc_small.sv
rename ume_reenc_small unit_under_proof
read_slang --blackboxed-module ume_reenc_small --top reenc_formal ume_pkg.sv ume_clock_gate.sv ume_reenc_slot.sv ume_reenc.sv ume_reenc_small.sv reenc_formal.sv
chtype -map ume_reenc_small unit_under_proof reenc_formal/t:ume_reenc_small
prep -top reenc_formal
memory_map
opt -fast
techmap t:$shiftx
setundef -zero

[files]
../../rtl/ume_pkg.sv
../common/ume_clock_gate.sv
../../rtl/reenc/ume_reenc_slot.sv
../../rtl/reenc/ume_reenc.sv
ume_reenc_small.sv
reenc_formal.sv
