rtl/init/ume_init_tree.sv
rtl/init/ume_init_retry.sv
rtl/init/ume_init_drain.sv
rtl/init/ume_init_stream.sv
rtl/init/ume_init.sv
