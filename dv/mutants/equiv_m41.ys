# Equivalence of mutant M41
# The MAC cache ties the execute stage's i_rec_hit low, and M41 ties it high.
# Both versions of the stage, at the MAC cache's parameters and with the input
# tied, are proved equal by induction. Run from the repository root:
#   yosys -q -l build/equiv_m41.log dv/mutants/equiv_m41.ys

# Read the stage with the input tied low
read_slang -D SYNTHESIS --ignore-assertions rtl/ume_pkg.sv rtl/meta/ume_meta_queue.sv rtl/meta/ume_ctr_update.sv rtl/meta/ume_meta_exec.sv --top ume_meta_exec -G COUNTER=0 -G SETS=32 -G WAYS=8
prep -top ume_meta_exec
delete -port ume_meta_exec/i_rec_hit
connect -set i_rec_hit 1'b0
rename -hide w:i_rec_hit
rename ume_meta_exec gold
design -stash gold

# Read it again with the input tied high
read_slang -D SYNTHESIS --ignore-assertions rtl/ume_pkg.sv rtl/meta/ume_meta_queue.sv rtl/meta/ume_ctr_update.sv rtl/meta/ume_meta_exec.sv --top ume_meta_exec -G COUNTER=0 -G SETS=32 -G WAYS=8
prep -top ume_meta_exec
delete -port ume_meta_exec/i_rec_hit
connect -set i_rec_hit 1'b1
rename -hide w:i_rec_hit
rename ume_meta_exec gate
design -stash gate

# Prove every output and register equal
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
equiv_make gold gate equiv
hierarchy -top equiv
async2sync
equiv_simple -seq 2
equiv_induct
equiv_status -assert
