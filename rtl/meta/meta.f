rtl/meta/ume_meta_queue.sv
rtl/meta/ume_meta_waitlist.sv
rtl/meta/ume_meta_wbuf.sv
rtl/meta/ume_meta_lru.sv
rtl/meta/ume_meta_inv_sweep.sv
rtl/meta/ume_meta_flush_sweep.sv
rtl/meta/ume_ctr_update.sv
rtl/meta/ume_meta_exec.sv
rtl/meta/ume_meta_install.sv
rtl/meta/ume_ctr_busy.sv
rtl/meta/ume_ctr_fill.sv
rtl/meta/ume_ctr_cache.sv
rtl/meta/ume_mac_fill.sv
rtl/meta/ume_mac_cache.sv
