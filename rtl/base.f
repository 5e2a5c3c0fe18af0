rtl/ume_pkg.sv
rtl/lib/ume_ram_1p.sv
rtl/lib/ume_ram_1r1w.sv
rtl/lib/ume_clock_gate.sv
rtl/lib/ume_sync_2ff.sv
