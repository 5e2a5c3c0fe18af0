[tasks]
check
reach

[options]
check: mode bmc
check: depth 32
reach: mode cover
reach: depth 31

[engines]
check: abc bmc3
reach: smtbmc yices

[script]
read_slang --ignore-assertions --top ume_init_small ume_pkg.sv ume_ram_1r1w.sv fakeregfile_64x64.sv ume_init_tree.sv ume_init_retry.sv ume_init_drain.sv ume_init_stream.sv ume_init.sv ume_init_small.sv
rename ume_init_small unit_under_proof
read_slang --blackboxed-module ume_init_small --top init_formal ume_pkg.sv ume_ram_1r1w.sv fakeregfile_64x64.sv ume_init_tree.sv ume_init_retry.sv ume_init_drain.sv ume_init_stream.sv ume_init.sv ume_init_small.sv init_formal.sv
chtype -map ume_init_small unit_under_proof init_formal/t:ume_init_small
prep -top init_formal
memory_map
opt -fast
techmap t:$shiftx
setundef -zero

[files]
../../rtl/ume_pkg.sv
../../rtl/lib/ume_ram_1r1w.sv
../../rtl/models/fakeregfile_64x64.sv
../../rtl/init/ume_init_tree.sv
../../rtl/init/ume_init_retry.sv
../../rtl/init/ume_init_drain.sv
../../rtl/init/ume_init_stream.sv
../../rtl/init/ume_init.sv
ume_init_small.sv
init_formal.sv
