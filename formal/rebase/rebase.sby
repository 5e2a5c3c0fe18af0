[tasks]
prove

[options]
prove: mode prove
prove: depth 1

[engines]
prove: smtbmc bitwuzla

[script]
read_slang --top rebase_formal ume_pkg.sv ume_ctr_update.sv rebase_formal.sv
prep -top rebase_formal
opt -fast

[files]
../../rtl/ume_pkg.sv
../../rtl/meta/ume_ctr_update.sv
rebase_formal.sv
