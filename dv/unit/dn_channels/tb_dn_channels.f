-f rtl/base.f
-f rtl/models.f
-f rtl/dn/ume_dn.f
dv/unit/dn_channels/tb_dn_channels_pkg.sv
dv/unit/dn_channels/ume_dn_channels_props.sv
dv/unit/dn_channels/tb_dn_dram.sv
dv/unit/dn_channels/tb_dn_channels.sv
