[tasks]
counter
reach

[options]
counter: mode bmc
counter: depth 28
reach: mode cover
reach: depth 30

[engines]
counter: smtbmc bitwuzla
reach: smtbmc yices

[script]
read_slang --ignore-assertions --top ume_ctr_cache_small ume_pkg.sv ume_ram_1p.sv fakeram7_64x256.sv fakeram7_256x256.sv ume_meta_queue.sv ume_meta_waitlist.sv ume_meta_wbuf.sv ume_meta_lru.sv ume_meta_inv_sweep.sv ume_meta_flush_sweep.sv ume_ctr_update.sv ume_meta_exec.sv ume_meta_install.sv ume_ctr_busy.sv ume_ctr_fill.sv ume_ctr_cache.sv ume_ctr_cache_small.sv
rename ume_ctr_cache_small unit_under_proof
read_slang --blackboxed-module ume_ctr_cache_small --top ctr_cache_formal ume_pkg.sv ume_ram_1p.sv fakeram7_64x256.sv fakeram7_256x256.sv ume_meta_queue.sv ume_meta_waitlist.sv ume_meta_wbuf.sv ume_meta_lru.sv ume_meta_inv_sweep.sv ume_meta_flush_sweep.sv ume_ctr_update.sv ume_meta_exec.sv ume_meta_install.sv ume_ctr_busy.sv ume_ctr_fill.sv ume_ctr_cache.sv ume_ctr_cache_small.sv ctr_cache_formal.sv
chtype -map ume_ctr_cache_small unit_under_proof ctr_cache_formal/t:ume_ctr_cache_small
prep -top ctr_cache_formal
memory_map
opt -fast

[files]
../../rtl/ume_pkg.sv
../../rtl/lib/ume_ram_1p.sv
../../rtl/models/fakeram7_64x256.sv
../../rtl/models/fakeram7_256x256.sv
../../rtl/meta/ume_meta_queue.sv
../../rtl/meta/ume_meta_waitlist.sv
../../rtl/meta/ume_meta_wbuf.sv
../../rtl/meta/ume_meta_lru.sv
../../rtl/meta/ume_meta_inv_sweep.sv
../../rtl/meta/ume_meta_flush_sweep.sv
../../rtl/meta/ume_ctr_update.sv
../../rtl/meta/ume_meta_exec.sv
../../rtl/meta/ume_meta_install.sv
../../rtl/meta/ume_ctr_busy.sv
../../rtl/meta/ume_ctr_fill.sv
../../rtl/meta/ume_ctr_cache.sv
ume_ctr_cache_small.sv
ctr_cache_formal.sv
