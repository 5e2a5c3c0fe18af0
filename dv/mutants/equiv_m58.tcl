# Equivalence of mutant M58
# Run from the repository root, with MUTANT naming the tree that holds the
# applied row (make mutants sets it):
#   MUTANT=build/mutants/M58 yosys -l build/equiv_m58.log -c dv/mutants/equiv_m58.tcl

set root [pwd]
set seen [file normalize dv/mutants/ume_mac_epoch_seen.sv]
if {![info exists ::env(MUTANT)] || ![file isdirectory $::env(MUTANT)/rtl]} {
  error "equiv_m58: MUTANT must name the tree that holds the applied row"
}

# Read one copy, cut its RAMs and rename its ex_epoch_r
# Both copies read one shared, unconstrained read data input in place of each
# RAM, and the RAM inputs become compared outputs. The two ex_epoch_r differ
# after every reset, so they keep apart names, and the bound point
# u_epoch_seen.seen (ex_valid && ex_epoch_r) is compared in their place.
proc read_copy {tree name} {
  global root seen
  puts "equiv_m58: reading $name from $tree"
  cd $tree
  yosys read_slang -D SYNTHESIS --ignore-assertions -f rtl/base.f -f rtl/meta/meta.f -f rtl/models.f $seen \
    --blackboxed-module ume_ram_1p --top ume_mac_cache
  cd $root
  yosys expose -evert ume_mac_cache/t:ume_ram_1p
  yosys hierarchy -top ume_mac_cache
  yosys prep -top ume_mac_cache
  yosys memory_map
  yosys opt_clean
  yosys cd ume_mac_cache
  yosys rename ex_epoch_r ex_epoch_$name
  yosys rename u_epoch_seen.i_ex_epoch u_epoch_seen.i_ex_epoch_$name
  yosys cd ..
  yosys rename ume_mac_cache $name
  yosys design -stash $name
}

read_copy $root gold
read_copy $::env(MUTANT) gate

# Match the copies
puts "equiv_m58: matching"
yosys design -copy-from gold -as gold gold
yosys design -copy-from gate -as gate gate
yosys tee -q equiv_make gold gate equiv
yosys hierarchy -top equiv
yosys async2sync

# Merge the common logic, keeping out the logic that reads or loads ex_epoch_r
yosys select -set epoch w:ex_epoch_* w:u_epoch_seen.i_ex_epoch_* %u {%ci*:-$equiv} \
  w:ex_epoch_* w:u_epoch_seen.i_ex_epoch_* %u {%co*:-$equiv} %u
yosys equiv_struct -icells * @epoch %d
puts "equiv_m58: proving the merged points"
yosys tee -q equiv_simple
yosys equiv_status

# Prove the held counts and the seen point by one-step induction
# The induction reads the logic of the two cycles around the epoch registers
# alone, which is enough because ex_go needs ex_valid and ex_epoch_r is loaded
# in exactly the cycles that set ex_valid. Logic left out only adds freedom.
puts "equiv_m58: proving the epoch points by induction"
yosys select -set front @epoch {%ci*:-$dff}
yosys select -set regs @front {%ci1:+$dff[Q]}
yosys select -set induct @front @regs %u @regs {%ci1:+$dff[D]} {%ci*:-$dff} %u {t:$equiv} %u
yosys equiv_induct -seq 1 @induct
yosys equiv_status -assert
puts "equiv_m58: proved"
