rtl/ume_pkg.sv
-f rtl/models.f
dv/top/ume_tb_top_pkg.sv
dv/top/tb_handshake_check.sv
dv/top/tb_apb_check.sv
dv/top/tb_axi_master.sv
dv/top/tb_dram.sv
dv/top/tb_top.sv
