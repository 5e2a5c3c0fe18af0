[tasks]
verify
update
answer

[options]
verify: mode prove
verify: depth 24
update: mode prove
update: depth 24
answer: mode prove

[engines]
verify: smtbmc yices
update: smtbmc yices
answer: abc pdr

[script]
verify: read_slang -D WALK_AGE_UPDATE=0 -D WALK_AGE_BOUND=440 --ignore-assertions --top walker_age_core rtl/ume_pkg.sv rtl/lib/ume_ram_1p.sv rtl/lib/ume_ram_1r1w.sv ume_clock_gate.sv -f rtl/models.f -f rtl/tree/tree.f walker_age_pkg.sv walker_age_core.sv
update: read_slang -D WALK_AGE_UPDATE=1 -D WALK_AGE_BOUND=3073 --ignore-assertions --top walker_age_core rtl/ume_pkg.sv rtl/lib/ume_ram_1p.sv rtl/lib/ume_ram_1r1w.sv ume_clock_gate.sv -f rtl/models.f -f rtl/tree/tree.f walker_age_pkg.sv walker_age_core.sv
answer: read_slang -D WALK_AGE_UPDATE=0 --ignore-assertions --top walker_age_core rtl/ume_pkg.sv rtl/lib/ume_ram_1p.sv rtl/lib/ume_ram_1r1w.sv ume_clock_gate.sv -f rtl/models.f -f rtl/tree/tree.f walker_age_pkg.sv walker_age_core.sv
rename walker_age_core unit_under_proof
verify: read_slang -D WALK_AGE_UPDATE=0 -D WALK_AGE_BOUND=440 --blackboxed-module walker_age_core --top walker_age_formal rtl/ume_pkg.sv rtl/lib/ume_ram_1p.sv rtl/lib/ume_ram_1r1w.sv ume_clock_gate.sv -f rtl/models.f -f rtl/tree/tree.f walker_age_pkg.sv walker_age_core.sv walker_age_formal.sv
update: read_slang -D WALK_AGE_UPDATE=1 -D WALK_AGE_BOUND=3073 --blackboxed-module walker_age_core --top walker_age_formal rtl/ume_pkg.sv rtl/lib/ume_ram_1p.sv rtl/lib/ume_ram_1r1w.sv ume_clock_gate.sv -f rtl/models.f -f rtl/tree/tree.f walker_age_pkg.sv walker_age_core.sv walker_age_formal.sv
answer: read_slang -D WALK_AGE_UPDATE=0 --blackboxed-module walker_age_core --top walker_age_formal rtl/ume_pkg.sv rtl/lib/ume_ram_1p.sv rtl/lib/ume_ram_1r1w.sv ume_clock_gate.sv -f rtl/models.f -f rtl/tree/tree.f walker_age_pkg.sv walker_age_core.sv walker_age_formal.sv
chtype -map walker_age_core unit_under_proof walker_age_formal/t:walker_age_core
prep -top walker_age_formal
memory_map
opt -fast
techmap t:$shiftx
setundef -zero

[files]
walker_age_pkg.sv
../../rtl
../common/ume_clock_gate.sv
walker_age_core.sv
walker_age_formal.sv
