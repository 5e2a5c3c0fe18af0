# Equivalence of mutant M32
# Run from the repository root, with MUTANT naming the tree that holds the
# applied row (make mutants sets it):
#   MUTANT=build/mutants/M32 yosys -l build/equiv_m32.log -c dv/mutants/equiv_m32.tcl

set root [pwd]
if {![info exists ::env(MUTANT)] || ![file isdirectory $::env(MUTANT)/rtl]} {
  error "equiv_m32: MUTANT must name the tree that holds the applied row"
}

# Read one copy without its assertions
proc read_copy {tree name} {
  global root
  puts "equiv_m32: reading $name from $tree"
  cd $tree
  yosys read_slang -D SYNTHESIS --ignore-assertions -f rtl/base.f -f rtl/regs/ume_regs.f --top ume_regs
  cd $root
  yosys hierarchy -top ume_regs
  yosys prep -top ume_regs
  yosys flatten
  yosys memory_map
  yosys opt_clean
  yosys rename ume_regs $name
  yosys design -stash $name
}

read_copy $root gold
read_copy $::env(MUTANT) gate

# Match the copies
puts "equiv_m32: matching"
yosys design -copy-from gold -as gold gold
yosys design -copy-from gate -as gate gate
yosys tee -q equiv_make gold gate equiv
yosys hierarchy -top equiv
yosys async2sync

# Prove every point
puts "equiv_m32: proving"
yosys tee -q equiv_simple -seq 2
yosys equiv_induct -seq 1
yosys equiv_status -assert
puts "equiv_m32: proved"
