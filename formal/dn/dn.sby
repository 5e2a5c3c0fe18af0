[tasks]
steer
merge
gate
arbiter
reach

[options]
steer: mode bmc
steer: depth 20
merge: mode bmc
merge: depth 20
gate: mode bmc
gate: depth 24
arbiter: mode bmc
arbiter: depth 20
reach: mode cover
reach: depth 20

[engines]
steer: smtbmc bitwuzla
merge: smtbmc bitwuzla
gate: abc bmc3
arbiter: abc bmc3
reach: smtbmc bitwuzla

[script]
read_slang --ignore-assertions --top ume_dn_channels_small ume_pkg.sv ume_clock_gate.sv ume_dn_fifo.sv ume_dn_arbiter.sv ume_dn_channels.sv dn_formal_pkg.sv ume_dn_channels_small.sv
rename ume_dn_channels_small unit_under_proof
steer: read_slang --blackboxed-module ume_dn_channels_small --top dn_formal -G CHECKS=1 -G FREE_RESET=1 ume_pkg.sv ume_clock_gate.sv ume_dn_fifo.sv ume_dn_arbiter.sv ume_dn_channels.sv dn_formal_pkg.sv tb_dn_channels_pkg.sv ume_dn_channels_small.sv dn_formal.sv
merge: read_slang --blackboxed-module ume_dn_channels_small --top dn_formal -G CHECKS=2 ume_pkg.sv ume_clock_gate.sv ume_dn_fifo.sv ume_dn_arbiter.sv ume_dn_channels.sv dn_formal_pkg.sv tb_dn_channels_pkg.sv ume_dn_channels_small.sv dn_formal.sv
gate: read_slang --blackboxed-module ume_dn_channels_small --top dn_formal -G CHECKS=4 -G FREE_RESET=1 ume_pkg.sv ume_clock_gate.sv ume_dn_fifo.sv ume_dn_arbiter.sv ume_dn_channels.sv dn_formal_pkg.sv tb_dn_channels_pkg.sv ume_dn_channels_small.sv dn_formal.sv
arbiter: read_slang --blackboxed-module ume_dn_channels_small --top dn_formal -G CHECKS=8 ume_pkg.sv ume_clock_gate.sv ume_dn_fifo.sv ume_dn_arbiter.sv ume_dn_channels.sv dn_formal_pkg.sv tb_dn_channels_pkg.sv ume_dn_channels_small.sv dn_formal.sv
reach: read_slang --blackboxed-module ume_dn_channels_small --top dn_formal -G CHECKS=0 ume_pkg.sv ume_clock_gate.sv ume_dn_fifo.sv ume_dn_arbiter.sv ume_dn_channels.sv dn_formal_pkg.sv tb_dn_channels_pkg.sv ume_dn_channels_small.sv dn_formal.sv
chtype -map ume_dn_channels_small unit_under_proof dn_formal/t:ume_dn_channels_small
prep -top dn_formal
flatten
memory_map
opt -fast

[files]
../../rtl/ume_pkg.sv
../common/ume_clock_gate.sv
../../rtl/dn/ume_dn_fifo.sv
../../rtl/dn/ume_dn_arbiter.sv
../../rtl/dn/ume_dn_channels.sv
../../dv/unit/dn_channels/tb_dn_channels_pkg.sv
dn_formal_pkg.sv
ume_dn_channels_small.sv
dn_formal.sv
