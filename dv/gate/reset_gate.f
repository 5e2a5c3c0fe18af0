rtl/ume_pkg.sv
-f rtl/models.f
dv/gate/tb_gate_reset.sv
